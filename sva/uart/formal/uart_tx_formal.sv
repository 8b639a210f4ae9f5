// Proof properties of uart_tx (SymbiYosys, k-induction) against a tick
// model of the specification's transmitter: state, pop and line exactly
// the model's (decisions on a tick in TX_IDLE, on the 16F-th tick of a
// character and the 16th of the mark; no character starts with CTS_EN set
// and CTS deasserted; a break of at least 16F ticks ends at the first tick
// after that with BREAK or TX_EN low), TX_BUSY outside TX_IDLE, and the pin
// the line one cycle late, held high in loopback.
module uart_tx_formal
  import uart_pkg::*;
(
  input logic                          pclk,
  input logic                          presetn,
  input logic                          baud_tx_tick,
  input logic                          regs_tx_enable,
  input logic                          regs_tx_break,
  input logic                          regs_tx_cts_en,
  input logic      [              1:0] regs_tx_data_bits,
  input logic      [              2:0] regs_tx_parity,
  input logic                          regs_tx_stop2,
  input logic                          regs_tx_loopback,
  input logic                          line_tx_cts,
  input logic      [TX_CHAR_WIDTH-1:0] fifo_tx_head,
  input logic                          fifo_tx_valid,
  input logic                          tx_fifo_pop,
  input logic                          tx_line_level,
  input logic                          tx_regs_busy,
  input logic                          uart_txd_o,
  input tx_state_e                     state_q,
  input logic      [        POS_W-1:0] pos_q,
  input logic      [      PHASE_W-1:0] phase_q,
  input logic      [TX_CHAR_WIDTH-1:0] shift_q,
  input logic                          parity_bit_q,
  input logic      [              7:0] break_count_q,
  input logic      [        POS_W-1:0] last_pos_q,
  input logic      [        POS_W-1:0] data_last_pos_q
);

  localparam int unsigned TICKS_W = 8;
  localparam logic [TICKS_W-1:0] TICKS_MAX = '1;
  localparam logic [TICKS_W-1:0] MARK_TICKS = TICKS_W'(16);

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  // FORMAT is written only while RX_EN, TX_EN, TX_BUSY are 0, and one APB
  // access at a time: TX_EN is 0 around the change. Parity codes above
  // space are stored as none.
  logic       enable_prev_q;
  logic       busy_prev_q;
  logic       loopback_prev_q;
  logic [6:0] format_prev_q;
  logic [6:0] format_now;

  assign format_now = {regs_tx_loopback, regs_tx_stop2, regs_tx_parity, regs_tx_data_bits};

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      enable_prev_q   <= 1'b0;
      busy_prev_q     <= 1'b0;
      loopback_prev_q <= 1'b0;
      format_prev_q   <= '0;
    end else begin
      enable_prev_q   <= regs_tx_enable;
      busy_prev_q     <= tx_regs_busy;
      loopback_prev_q <= regs_tx_loopback;
      format_prev_q   <= format_now;
    end
  end

  always_comb begin
    assume (regs_tx_parity <= 3'(PARITY_SPACE));
    if (presetn && formal_started_q && format_now != format_prev_q) begin
      assume (!regs_tx_enable && !enable_prev_q && !busy_prev_q);
    end
  end

  // ---------------------------------------------------- the specification's model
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
  assign parity_on = (regs_tx_parity != 3'(PARITY_NONE));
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
    unique case (regs_tx_parity)
      3'(PARITY_ODD):  parity_expected = !ones;
      3'(PARITY_EVEN): parity_expected = ones;
      3'(PARITY_MARK): parity_expected = 1'b1;
      default:         parity_expected = 1'b0;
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

  // ------------------------------------------------------ registered history
  logic                      past_run_q;
  tx_state_e                 state_prev_q;
  logic        [TICKS_W-1:0] ticks_prev_q;
  int unsigned               frame_ticks_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q         <= 1'b0;
      state_prev_q       <= TX_IDLE;
      ticks_prev_q       <= '0;
      frame_ticks_prev_q <= 0;
    end else begin
      past_run_q         <= 1'b1;
      state_prev_q       <= state_q;
      ticks_prev_q       <= ticks_q;
      frame_ticks_prev_q <= frame_ticks;
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      p_state_is_model : assert (state_q == model_state_q);
      p_pop_is_model : assert (tx_fifo_pop == model_pop);
      p_no_start_without_cts : assert (!tx_fifo_pop || !regs_tx_cts_en || line_tx_cts);
      p_pop_only_enabled : assert (!tx_fifo_pop || (regs_tx_enable && fifo_tx_valid));
      p_line_is_model : assert (tx_line_level == line_expected);
      p_busy_not_idle : assert (tx_regs_busy == (model_state_q != TX_IDLE));
      p_txd_is_line : assert (uart_txd_o == (tx_line_level || loopback_prev_q));
      // Induction invariants: the counters and the shift register against
      // the model.
      if (model_state_q == TX_FRAME) begin
        p_frame_ticks : assert (int'(ticks_q) < frame_ticks);
        p_pos : assert (int'(pos_q) == frame_bit && int'(phase_q) == int'(ticks_q) % 16);
        p_parity_bit : assert (parity_bit_q == parity_expected);
        if (frame_bit <= data_count) begin
          p_shift : assert (shift_q == (model_char_q >> frame_bit));
        end
      end
      if (model_state_q == TX_MARK) begin
        p_mark_ticks : assert (ticks_q < MARK_TICKS && phase_q == ticks_q[PHASE_W-1:0]);
      end
      if (model_state_q == TX_BREAK) begin
        p_break_count :
        assert (int'(break_count_q) == ((int'(ticks_q) >= frame_ticks - 1) ? 0 :
                                        frame_ticks - 1 - int'(ticks_q)));
      end
      if (model_state_q != TX_IDLE) begin
        p_format_flops :
        assert (int'(last_pos_q) == frame_ticks / 16 - 1 && int'(data_last_pos_q) == data_count);
      end
    end else begin
      p_txd_high_in_reset : assert (uart_txd_o);
    end
  end

  // A break leaves TX_BREAK no sooner than 16F ticks after its entry.
  always_comb begin
    if (presetn && past_run_q && state_prev_q == TX_BREAK && state_q != TX_BREAK) begin
      p_break_minimum : assert (int'(ticks_prev_q) >= frame_ticks_prev_q - 1);
    end
  end

endmodule

bind uart_tx uart_tx_formal u_tx_formal (
  .pclk             (pclk),
  .presetn          (presetn),
  .baud_tx_tick     (baud_tx_tick),
  .regs_tx_enable   (regs_tx_enable),
  .regs_tx_break    (regs_tx_break),
  .regs_tx_cts_en   (regs_tx_cts_en),
  .regs_tx_data_bits(regs_tx_data_bits),
  .regs_tx_parity   (regs_tx_parity),
  .regs_tx_stop2    (regs_tx_stop2),
  .regs_tx_loopback (regs_tx_loopback),
  .line_tx_cts      (line_tx_cts),
  .fifo_tx_head     (fifo_tx_head),
  .fifo_tx_valid    (fifo_tx_valid),
  .tx_fifo_pop      (tx_fifo_pop),
  .tx_line_level    (tx_line_level),
  .tx_regs_busy     (tx_regs_busy),
  .uart_txd_o       (uart_txd_o),
  .state_q          (state_q),
  .pos_q            (pos_q),
  .phase_q          (phase_q),
  .shift_q          (shift_q),
  .parity_bit_q     (parity_bit_q),
  .break_count_q    (break_count_q),
  .last_pos_q       (last_pos_q),
  .data_last_pos_q  (data_last_pos_q)
);
