// Cover points of uart_rx for the coverage target: each format field and
// flag, starts by the length of the low, noise at each sample, breaks of one
// and many characters, back-to-back from fast and slow remotes, disable
// mid-character, the detector's resume, the RX timeout at N = 1, 4, 255 and
// its restart by a pop, a reset mid-character.
module uart_rx_cover
  import uart_pkg::*;
(
  input logic                                pclk,
  input logic                                presetn,
  input rx_state_e                           state_q,
  input logic                                baud_rx_tick,
  input logic                                line_rx_level,
  input logic                                regs_rx_enable,
  input logic            [              1:0] regs_rx_data_bits,
  input parity_e                             regs_rx_parity,
  input logic                                regs_rx_stop2,
  input logic            [ RX_TIMEOUT_W-1:0] regs_rx_timeout_chars,
  input logic                                regs_rx_pop,
  input logic                                fifo_rx_empty,
  input rx_resume_t                          ab_rx_resume,
  input logic                                resume_enter,
  input logic                                resume_past_stop,
  input logic                                discard_q,
  input logic                                decide,
  input logic                                at_start,
  input logic                                stop_decide,
  input logic                                bit_value,
  input logic                                sample_first_q,
  input logic                                sample_second_q,
  input rx_char_strobe_t                     char_d,
  input logic            [        POS_W-1:0] frame_bits,
  input logic                                timeout_expire,
  input logic                                timeout_armed_q,
  input logic            [POS_W+PHASE_W-1:0] timeout_tick_q,
  input logic            [POS_W+PHASE_W-1:0] char_ticks_m1
);

  localparam int unsigned TICKS_PER_BIT = 16;

  bit          reset_done = 1'b0;
  logic        detect_tick;
  logic        start_decided;
  // Low samples from the detection tick on, while the line has stayed low.
  int unsigned low_ticks_q;
  int unsigned low_ticks;
  logic        low_unbroken_q;
  // Ticks from the last good stop decision to the next detection tick.
  int unsigned gap_ticks_q;
  logic        gap_open_q;
  logic        gap_after_discard_q;
  // Low ticks in RX_WAIT_HIGH after a break character.
  int unsigned break_low_ticks_q;
  logic        after_break_q;
  logic        good_stop;

  always @(posedge presetn) reset_done <= 1'b1;

  assign detect_tick   = (state_q == RX_IDLE) && baud_rx_tick && !line_rx_level;
  assign start_decided = decide && at_start;
  assign low_ticks     = low_ticks_q + ((low_unbroken_q && !line_rx_level) ? 1 : 0);
  assign good_stop     = stop_decide && bit_value;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      low_ticks_q         <= 0;
      low_unbroken_q      <= 1'b0;
      gap_ticks_q         <= 0;
      gap_open_q          <= 1'b0;
      gap_after_discard_q <= 1'b0;
      break_low_ticks_q   <= 0;
      after_break_q       <= 1'b0;
    end else begin
      if (detect_tick) begin
        low_ticks_q    <= 1;
        low_unbroken_q <= 1'b1;
      end else if (state_q == RX_FRAME && baud_rx_tick && low_unbroken_q) begin
        low_ticks_q    <= low_ticks;
        low_unbroken_q <= !line_rx_level;
      end
      if (good_stop) begin
        gap_ticks_q         <= 0;
        gap_open_q          <= 1'b1;
        gap_after_discard_q <= discard_q;
      end else if (state_q != RX_IDLE || detect_tick) begin
        gap_open_q <= 1'b0;
      end else if (baud_rx_tick) begin
        gap_ticks_q <= gap_ticks_q + 1;
      end
      if (char_d.valid && char_d.word.brk) begin
        break_low_ticks_q <= 0;
        after_break_q     <= 1'b1;
      end else if (state_q != RX_WAIT_HIGH) begin
        after_break_q <= 1'b0;
      end else if (baud_rx_tick && !line_rx_level) begin
        break_low_ticks_q <= break_low_ticks_q + 1;
      end
    end
  end

  // Formats, each field at a character strobe.
  c_rx_bits_5 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && regs_rx_data_bits == 2'd0);
  c_rx_bits_6 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && regs_rx_data_bits == 2'd1);
  c_rx_bits_7 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && regs_rx_data_bits == 2'd2);
  c_rx_bits_8 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && regs_rx_data_bits == 2'd3);
  c_rx_parity_none :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && regs_rx_parity == PARITY_NONE);
  c_rx_parity_odd :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && regs_rx_parity == PARITY_ODD);
  c_rx_parity_even :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && regs_rx_parity == PARITY_EVEN);
  c_rx_parity_mark :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && regs_rx_parity == PARITY_MARK);
  c_rx_parity_space :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && regs_rx_parity == PARITY_SPACE);
  c_rx_stop_1 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && !regs_rx_stop2);
  c_rx_stop_2 :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && regs_rx_stop2);

  // Flags.
  c_rx_flag_noise :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && char_d.word.noise);
  c_rx_flag_parity :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && char_d.word.parity);
  c_rx_flag_framing :
  cover property (@(posedge pclk) disable iff (!presetn)
    char_d.valid && char_d.word.framing && !char_d.word.brk);
  c_rx_flag_break :
  cover property (@(posedge pclk) disable iff (!presetn) char_d.valid && char_d.word.brk);

  // Start bit decided after a low of n ticks: 5 to 7 are false starts, 8
  // and 9 hold two or three of the samples at phases 6, 7, 8.
  c_rx_low_5_false_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_decided && bit_value && low_ticks == 5);
  c_rx_low_6_false_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_decided && bit_value && low_ticks == 6);
  c_rx_low_7_false_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_decided && bit_value && low_ticks == 7);
  c_rx_low_8_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_decided && !bit_value && low_ticks == 8 && line_rx_level);
  c_rx_low_9_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_decided && !bit_value && low_ticks == 9);

  // Noise: the sample that disagrees with the other two, at each phase.
  c_rx_noise_sample_6 :
  cover property (@(posedge pclk) disable iff (!presetn)
    decide && sample_first_q != sample_second_q && sample_second_q == line_rx_level);
  c_rx_noise_sample_7 :
  cover property (@(posedge pclk) disable iff (!presetn)
    decide && sample_first_q == line_rx_level && sample_second_q != line_rx_level);
  c_rx_noise_sample_8 :
  cover property (@(posedge pclk) disable iff (!presetn)
    decide && sample_first_q == sample_second_q && sample_second_q != line_rx_level);

  // Breaks: the line back high within a character time, or low for more
  // than one more character time.
  c_rx_break_one_char :
  cover property (@(posedge pclk) disable iff (!presetn)
    after_break_q && state_q == RX_WAIT_HIGH && baud_rx_tick && line_rx_level
    && break_low_ticks_q < TICKS_PER_BIT * int'(frame_bits));
  c_rx_break_many_chars :
  cover property (@(posedge pclk) disable iff (!presetn)
    after_break_q && break_low_ticks_q == 2 * TICKS_PER_BIT * int'(frame_bits));

  // Back to back: a start detected 8 to 9 ticks after the stop decision
  // from a remote at the same rate; a fast remote's comes earlier, a slow
  // one's later, within the bit.
  c_rx_back_to_back :
  cover property (@(posedge pclk) disable iff (!presetn)
    detect_tick && gap_open_q && !regs_rx_stop2 && gap_ticks_q + 1 inside {[8 : 9]});
  c_rx_back_to_back_fast :
  cover property (@(posedge pclk) disable iff (!presetn)
    detect_tick && gap_open_q && !regs_rx_stop2 && gap_ticks_q + 1 <= 6);
  c_rx_back_to_back_slow :
  cover property (@(posedge pclk) disable iff (!presetn)
    detect_tick && gap_open_q && !regs_rx_stop2 && gap_ticks_q + 1 inside {[11 : 16]});

  c_rx_disable_mid_char :
  cover property (@(posedge pclk) disable iff (!presetn) !regs_rx_enable && state_q == RX_FRAME);

  // The detector's resume: inside the character, beyond its stop bit, and
  // a character right behind the discarded one.
  c_rx_resume_discard :
  cover property (@(posedge pclk) disable iff (!presetn) resume_enter);
  c_rx_resume_past_stop :
  cover property (@(posedge pclk) disable iff (!presetn)
    regs_rx_enable && ab_rx_resume.valid && resume_past_stop);
  c_rx_discard_then_back_to_back :
  cover property (@(posedge pclk) disable iff (!presetn)
    detect_tick && gap_open_q && gap_after_discard_q && gap_ticks_q < TICKS_PER_BIT * 2);

  // RX timeout.
  c_rx_timeout_n1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    timeout_expire && regs_rx_timeout_chars == 8'd1);
  c_rx_timeout_n4 :
  cover property (@(posedge pclk) disable iff (!presetn)
    timeout_expire && regs_rx_timeout_chars == 8'd4);
  c_rx_timeout_n255 :
  cover property (@(posedge pclk) disable iff (!presetn)
    timeout_expire && regs_rx_timeout_chars == 8'd255);
  c_rx_timeout_restart_by_pop :
  cover property (@(posedge pclk) disable iff (!presetn)
    regs_rx_pop && !fifo_rx_empty && regs_rx_timeout_chars != '0 && timeout_armed_q
    && timeout_tick_q != char_ticks_m1);

  c_rx_reset_mid_char :
  cover property (@(negedge presetn) reset_done && state_q == RX_FRAME);

endmodule

bind uart_rx uart_rx_cover u_rx_cover (
  .pclk                 (pclk),
  .presetn              (presetn),
  .state_q              (state_q),
  .baud_rx_tick         (baud_rx_tick),
  .line_rx_level        (line_rx_level),
  .regs_rx_enable       (regs_rx_enable),
  .regs_rx_data_bits    (regs_rx_data_bits),
  .regs_rx_parity       (regs_rx_parity),
  .regs_rx_stop2        (regs_rx_stop2),
  .regs_rx_timeout_chars(regs_rx_timeout_chars),
  .regs_rx_pop          (regs_rx_pop),
  .fifo_rx_empty        (fifo_rx_empty),
  .ab_rx_resume         (ab_rx_resume),
  .resume_enter         (resume_enter),
  .resume_past_stop     (resume_past_stop),
  .discard_q            (discard_q),
  .decide               (decide),
  .at_start             (at_start),
  .stop_decide          (stop_decide),
  .bit_value            (bit_value),
  .sample_first_q       (sample_first_q),
  .sample_second_q      (sample_second_q),
  .char_d               (char_d),
  .frame_bits           (frame_bits),
  .timeout_expire       (timeout_expire),
  .timeout_armed_q      (timeout_armed_q),
  .timeout_tick_q       (timeout_tick_q),
  .char_ticks_m1        (char_ticks_m1)
);
