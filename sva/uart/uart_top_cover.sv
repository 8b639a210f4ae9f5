// Cover points of the uart top level for the coverage target: loopback of
// every data width, with parity, with two stop bits and of a break; a
// character sent at a fractional divisor; 1,000 characters received after an
// auto-baud success.
module uart_top_cover
  import uart_pkg::*;
(
  input logic                        pclk,
  input logic                        presetn,
  input uart_format_t                regs_format,
  input logic            [DIV_W-1:0] regs_baud_divisor,
  input rx_char_strobe_t             rx_fifo_char,
  input logic                        tx_fifo_pop,
  input ab_result_t                  ab_regs_result
);

  localparam int unsigned CHARS_AFTER_AUTOBAUD = 1000;

  logic        loopback_char;
  int unsigned chars_after_autobaud_q;
  logic        autobaud_done_q;

  assign loopback_char = rx_fifo_char.valid && regs_format.loopback;

  // Characters without a flag since the last detector success.
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      chars_after_autobaud_q <= 0;
      autobaud_done_q        <= 1'b0;
    end else if (ab_regs_result.valid) begin
      chars_after_autobaud_q <= 0;
      autobaud_done_q        <= ab_regs_result.success;
    end else if (rx_fifo_char.valid && autobaud_done_q) begin
      if (rx_fifo_char.word[11:8] == '0) begin
        chars_after_autobaud_q <= chars_after_autobaud_q + 1;
      end else begin
        autobaud_done_q <= 1'b0;
      end
    end
  end

  c_top_loopback_bits_5 :
  cover property (@(posedge pclk) disable iff (!presetn)
    loopback_char && regs_format.data_bits == 2'd0);
  c_top_loopback_bits_6 :
  cover property (@(posedge pclk) disable iff (!presetn)
    loopback_char && regs_format.data_bits == 2'd1);
  c_top_loopback_bits_7 :
  cover property (@(posedge pclk) disable iff (!presetn)
    loopback_char && regs_format.data_bits == 2'd2);
  c_top_loopback_bits_8 :
  cover property (@(posedge pclk) disable iff (!presetn)
    loopback_char && regs_format.data_bits == 2'd3);
  c_top_loopback_parity :
  cover property (@(posedge pclk) disable iff (!presetn)
    loopback_char && regs_format.parity != PARITY_NONE);
  c_top_loopback_stop_2 :
  cover property (@(posedge pclk) disable iff (!presetn) loopback_char && regs_format.stop2);
  c_top_loopback_break :
  cover property (@(posedge pclk) disable iff (!presetn) loopback_char && rx_fifo_char.word.brk);
  c_top_tx_fractional_divisor :
  cover property (@(posedge pclk) disable iff (!presetn)
    tx_fifo_pop && regs_baud_divisor[DIV_FRAC_W-1:0] != '0);
  c_top_autobaud_then_1000_chars :
  cover property (@(posedge pclk) disable iff (!presetn)
    chars_after_autobaud_q == CHARS_AFTER_AUTOBAUD);

endmodule

bind uart uart_top_cover u_top_cover (
  .pclk             (pclk),
  .presetn          (presetn),
  .regs_format      (regs_format),
  .regs_baud_divisor(regs_baud_divisor),
  .rx_fifo_char     (rx_fifo_char),
  .tx_fifo_pop      (tx_fifo_pop),
  .ab_regs_result   (ab_regs_result)
);
