// Cover points of uart_tx for the coverage target: every format field,
// back-to-back characters, CTS dropped mid-character and found deasserted
// at the decision, breaks from idle and after a character, of the minimum
// length and longer, and ended by TX_EN, TX_EN cleared mid-character, a
// character and a break in loopback, a reset mid-character.
module uart_tx_cover
  import uart_pkg::*;
(
  input logic                  pclk,
  input logic                  presetn,
  input tx_state_e             state_q,
  input tx_state_e             state_d,
  input logic                  baud_tx_tick,
  input logic                  decide,
  input logic                  last_tick,
  input logic                  start_char,
  input logic                  start_break,
  input logic                  regs_tx_enable,
  input logic                  regs_tx_break,
  input logic                  regs_tx_cts_en,
  input logic      [      1:0] regs_tx_data_bits,
  input parity_e               regs_tx_parity,
  input logic                  regs_tx_stop2,
  input logic                  regs_tx_loopback,
  input logic                  line_tx_cts,
  input logic                  fifo_tx_valid,
  input logic      [POS_W-1:0] frame_bits
);

  localparam int unsigned TICKS_PER_BIT = 16;

  bit          reset_done = 1'b0;
  logic        cts_prev_q;
  // Ticks in TX_BREAK, the entry tick excluded.
  int unsigned break_ticks_q;
  logic        break_end;

  always @(posedge presetn) reset_done <= 1'b1;

  assign break_end = (state_q == TX_BREAK) && (state_d == TX_MARK);

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      cts_prev_q    <= 1'b0;
      break_ticks_q <= 0;
    end else begin
      cts_prev_q <= line_tx_cts;
      if (start_break) begin
        break_ticks_q <= 0;
      end else if (state_q == TX_BREAK && baud_tx_tick) begin
        break_ticks_q <= break_ticks_q + 1;
      end
    end
  end

  c_tx_bits_5 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_data_bits == 2'd0);
  c_tx_bits_6 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_data_bits == 2'd1);
  c_tx_bits_7 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_data_bits == 2'd2);
  c_tx_bits_8 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_data_bits == 2'd3);
  c_tx_parity_none :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_char && regs_tx_parity == PARITY_NONE);
  c_tx_parity_odd :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_char && regs_tx_parity == PARITY_ODD);
  c_tx_parity_even :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_char && regs_tx_parity == PARITY_EVEN);
  c_tx_parity_mark :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_char && regs_tx_parity == PARITY_MARK);
  c_tx_parity_space :
  cover property (@(posedge pclk) disable iff (!presetn)
    start_char && regs_tx_parity == PARITY_SPACE);
  c_tx_stop_1 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && !regs_tx_stop2);
  c_tx_stop_2 :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_stop2);

  c_tx_back_to_back :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && state_q == TX_FRAME);
  c_tx_cts_drop_mid_char :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == TX_FRAME && !last_tick && regs_tx_cts_en && cts_prev_q && !line_tx_cts);
  c_tx_cts_held_at_decision :
  cover property (@(posedge pclk) disable iff (!presetn)
    last_tick && state_q == TX_FRAME && regs_tx_enable && !regs_tx_break && fifo_tx_valid
    && regs_tx_cts_en && !line_tx_cts);

  c_tx_break_from_idle :
  cover property (@(posedge pclk) disable iff (!presetn) start_break && state_q == TX_IDLE);
  c_tx_break_after_char :
  cover property (@(posedge pclk) disable iff (!presetn) start_break && state_q == TX_FRAME);
  c_tx_break_minimum :
  cover property (@(posedge pclk) disable iff (!presetn)
    break_end && break_ticks_q + 1 == TICKS_PER_BIT * int'(frame_bits));
  c_tx_break_long :
  cover property (@(posedge pclk) disable iff (!presetn)
    break_end && break_ticks_q + 1 > TICKS_PER_BIT * int'(frame_bits));
  c_tx_break_ended_by_disable :
  cover property (@(posedge pclk) disable iff (!presetn) break_end && regs_tx_break);

  c_tx_disable_mid_char :
  cover property (@(posedge pclk) disable iff (!presetn) !regs_tx_enable && state_q == TX_FRAME);

  c_tx_loopback_char :
  cover property (@(posedge pclk) disable iff (!presetn) start_char && regs_tx_loopback);
  c_tx_loopback_break :
  cover property (@(posedge pclk) disable iff (!presetn) start_break && regs_tx_loopback);

  c_tx_reset_mid_char :
  cover property (@(negedge presetn) reset_done && state_q == TX_FRAME);

endmodule

bind uart_tx uart_tx_cover u_tx_cover (
  .pclk             (pclk),
  .presetn          (presetn),
  .state_q          (state_q),
  .state_d          (state_d),
  .baud_tx_tick     (baud_tx_tick),
  .decide           (decide),
  .last_tick        (last_tick),
  .start_char       (start_char),
  .start_break      (start_break),
  .regs_tx_enable   (regs_tx_enable),
  .regs_tx_break    (regs_tx_break),
  .regs_tx_cts_en   (regs_tx_cts_en),
  .regs_tx_data_bits(regs_tx_data_bits),
  .regs_tx_parity   (regs_tx_parity),
  .regs_tx_stop2    (regs_tx_stop2),
  .regs_tx_loopback (regs_tx_loopback),
  .line_tx_cts      (line_tx_cts),
  .fifo_tx_valid    (fifo_tx_valid),
  .frame_bits       (frame_bits)
);
