// Bound assertions for uart_tx, the concurrent counterparts of its formal
// proof: state, TX FIFO pop and line exactly those of a tick model of the
// specification's transmitter (decisions, 16F ticks a character, 16 of
// mark, a break of at least 16F ticks), no start with CTS_EN and CTS
// deasserted, TX_BUSY outside TX_IDLE, the pin the line one cycle late and
// high in reset and loopback.
module uart_tx_checker
  import uart_pkg::*;
(
  input logic                          pclk,
  input logic                          presetn,
  input logic                          baud_tx_tick,
  input logic                          regs_tx_enable,
  input logic                          regs_tx_break,
  input logic                          regs_tx_cts_en,
  input logic      [              1:0] regs_tx_data_bits,
  input parity_e                       regs_tx_parity,
  input logic                          regs_tx_stop2,
  input logic                          regs_tx_loopback,
  input logic                          line_tx_cts,
  input logic      [TX_CHAR_WIDTH-1:0] fifo_tx_head,
  input logic                          fifo_tx_valid,
  input logic                          tx_fifo_pop,
  input logic                          tx_line_level,
  input logic                          tx_regs_busy,
  input logic                          uart_txd_o,
  input tx_state_e                     state_q
);

  localparam int unsigned TICKS_W = 8;
  localparam logic [TICKS_W-1:0] TICKS_MAX = '1;
  localparam logic [TICKS_W-1:0] MARK_TICKS = TICKS_W'(16);

  // --------------------------------------------------- the specification's model
  // F = 1 + D + P + S bits; a character lasts 16F ticks from its decision
  // tick, the mark 16; frame bit b = ticks / 16.
  int unsigned                     data_count;
  int unsigned                     frame_ticks;
  logic                            parity_on;
  logic        [      TICKS_W-1:0] ticks_q;
  tx_state_e                       model_state_q;
  logic        [TX_CHAR_WIDTH-1:0] model_char_q;
  logic                            decision;
  logic                            model_pop;
  logic                            break_end;
  logic                            cts_allows;
  int unsigned                     frame_bit;
  logic                            parity_expected;
  logic                            line_expected;

  assign data_count = DATA_BITS_MIN + int'(regs_tx_data_bits);
  assign parity_on = (regs_tx_parity != PARITY_NONE);
  assign frame_ticks = 16 * (1 + data_count + int'(parity_on) + 1 + int'(regs_tx_stop2));
  assign cts_allows = !regs_tx_cts_en || line_tx_cts;
  assign decision = baud_tx_tick && ((model_state_q == TX_IDLE)
      || ((model_state_q == TX_FRAME) && (int'(ticks_q) == frame_ticks - 1))
      || ((model_state_q == TX_MARK) && (ticks_q == MARK_TICKS - TICKS_W'(1))));
  assign model_pop = decision && regs_tx_enable && !regs_tx_break && fifo_tx_valid && cts_allows;
  assign break_end = baud_tx_tick && (model_state_q == TX_BREAK)
      && (int'(ticks_q) >= frame_ticks - 1) && (!regs_tx_break || !regs_tx_enable);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_state_q <= TX_IDLE;
      ticks_q       <= '0;
      model_char_q  <= '0;
    end else begin
      if (decision) begin
        ticks_q <= '0;
        if (regs_tx_enable && regs_tx_break) model_state_q <= TX_BREAK;
        else if (model_pop) model_state_q <= TX_FRAME;
        else model_state_q <= TX_IDLE;
      end else if (break_end) begin
        ticks_q       <= '0;
        model_state_q <= TX_MARK;
      end else if (baud_tx_tick && model_state_q != TX_IDLE && ticks_q != TICKS_MAX) begin
        ticks_q <= ticks_q + TICKS_W'(1);
      end
      if (model_pop) model_char_q <= fifo_tx_head;
    end
  end

  always_comb begin
    logic ones;
    ones = 1'b0;
    for (int bit_index = 0; bit_index < DATA_BITS_MAX; bit_index++) begin
      if (bit_index < data_count) ones = ones ^ model_char_q[bit_index];
    end
    case (regs_tx_parity)
      PARITY_ODD:  parity_expected = !ones;
      PARITY_EVEN: parity_expected = ones;
      PARITY_MARK: parity_expected = 1'b1;
      default:     parity_expected = 1'b0;
    endcase
  end

  assign frame_bit = int'(ticks_q) / 16;

  always_comb begin
    line_expected = 1'b1;
    if (model_state_q == TX_BREAK) begin
      line_expected = 1'b0;
    end else if (model_state_q == TX_FRAME) begin
      if (frame_bit == 0) line_expected = 1'b0;
      else if (frame_bit <= data_count) line_expected = model_char_q[3'(frame_bit-1)];
      else if (parity_on && frame_bit == data_count + 1) line_expected = parity_expected;
    end
  end

  // ------------------------------------------------------------- properties
  a_state_is_model :
  assert property (@(posedge pclk) disable iff (!presetn) state_q == model_state_q)
  else $error("transmitter state %s, model %s", state_q.name(), model_state_q.name());

  a_pop_is_model :
  assert property (@(posedge pclk) disable iff (!presetn) tx_fifo_pop == model_pop)
  else $error("TX FIFO pop %b, model %b", tx_fifo_pop, model_pop);

  a_no_start_without_cts :
  assert property (@(posedge pclk) disable iff (!presetn)
    tx_fifo_pop |-> !regs_tx_cts_en || line_tx_cts)
  else $error("character started with CTS_EN set and CTS deasserted");

  a_pop_only_enabled :
  assert property (@(posedge pclk) disable iff (!presetn)
    tx_fifo_pop |-> regs_tx_enable && fifo_tx_valid)
  else $error("TX FIFO popped with TX_EN 0 or the FIFO empty");

  a_line_is_model :
  assert property (@(posedge pclk) disable iff (!presetn) tx_line_level == line_expected)
  else
    $error(
      "transmitter line %b, model %b (frame bit %0d)", tx_line_level, line_expected, frame_bit
    );

  a_busy_not_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
    tx_regs_busy == (model_state_q != TX_IDLE))
  else $error("TX_BUSY %b in model state %s", tx_regs_busy, model_state_q.name());

  a_txd_is_line :
  assert property (@(posedge pclk) disable iff (!presetn)
    1'b1 |=> uart_txd_o == (tx_line_level || $past(
    regs_tx_loopback
  )))
  else $error("uart_txd_o not the line one cycle late (held high in loopback)");

  a_break_minimum :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == TX_BREAK ##1 state_q != TX_BREAK |-> int'($past(
    ticks_q
  )) >= $past(
    frame_ticks
  ) - 1)
  else $error("break ended before 16F ticks");

  always @(posedge pclk) begin
    if (presetn !== 1'b1) begin
      a_txd_high_in_reset :
      assert (uart_txd_o === 1'b1)
      else $error("uart_txd_o not 1 in reset");
    end
  end

endmodule

bind uart_tx uart_tx_checker u_checker (.*);
