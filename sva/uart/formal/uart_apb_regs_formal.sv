// Proof properties of uart_apb_regs (SymbiYosys, k-induction) against any
// APB4 requester: pready in every access phase and only there; pslverr
// exactly for an unmapped offset or a write the refusal table refuses,
// decided on the setup phase; a refused or unmapped write changes nothing
// and starts no command; each register changes only by an accepted write
// to it (BAUD also by a detector install), with pstrb merging and the
// clamps; commands and FIFO strobes only in the access phase of their own
// access; W1C sticky bits set by their events, cleared only by a W1C, a set
// winning; AB_BUSY never with TX_EN or TX_BUSY; TX_EMPTY the FIFO and the
// transmitter idle.
module uart_apb_regs_formal
  import uart_pkg::*;
#(
  parameter  int unsigned RX_FIFO_DEPTH  = 16,
  parameter  int unsigned TX_FIFO_DEPTH  = 16,
  parameter  int unsigned APB_ADDR_WIDTH = 12,
  localparam int unsigned RX_LEVEL_W     = $clog2(RX_FIFO_DEPTH + 1),
  localparam int unsigned TX_LEVEL_W     = $clog2(TX_FIFO_DEPTH + 1)
) (
  input logic                                   pclk,
  input logic                                   presetn,
  input logic                                   psel,
  input logic                                   penable,
  input logic                                   pwrite,
  input logic            [  APB_ADDR_WIDTH-1:0] paddr,
  input logic            [                31:0] pwdata,
  input logic            [                 3:0] pstrb,
  input logic            [                31:0] prdata,
  input logic                                   pready,
  input logic                                   pslverr,
  input logic                                   fifo_regs_rx_valid,
  input logic                                   fifo_regs_rx_full,
  input logic            [      RX_LEVEL_W-1:0] fifo_regs_rx_level,
  input logic                                   fifo_regs_rx_overflow,
  input logic                                   fifo_regs_tx_valid,
  input logic                                   fifo_regs_tx_full,
  input logic            [      TX_LEVEL_W-1:0] fifo_regs_tx_level,
  input rx_char_strobe_t                        rx_regs_char,
  input logic                                   rx_regs_timeout,
  input logic                                   tx_regs_busy,
  input ab_result_t                             ab_regs_result,
  input logic                                   ab_regs_busy,
  input logic                                   line_regs_cts,
  input logic                                   regs_rx_pop,
  input logic                                   regs_rx_flush,
  input tx_push_t                               regs_tx_push,
  input logic                                   regs_tx_flush,
  input logic                                   regs_ab_start,
  input logic                                   regs_ab_stop,
  input uart_ctrl_t                             ctrl_q,
  input uart_format_t                           format_q,
  input logic            [           DIV_W-1:0] baud_q,
  input logic            [                 8:0] rx_thresh_q,
  input logic            [                 8:0] tx_thresh_q,
  input logic            [                 8:0] rts_thresh_q,
  input logic            [                 7:0] rx_timeout_q,
  input logic            [       IRQ_COUNT-1:0] irq_enable_q,
  input logic            [IRQ_STICKY_COUNT-1:0] irq_sticky_q,
  input logic            [       IRQ_COUNT-1:0] irq_status,
  input logic                                   irq_o,
  input ab_cause_e                              ab_cause_q,
  input logic                                   write_ctrl_q,
  input logic                                   write_format_q,
  input logic                                   write_baud_q,
  input logic                                   write_rx_thresh_q,
  input logic                                   write_tx_thresh_q,
  input logic                                   write_rts_thresh_q,
  input logic                                   write_rx_timeout_q,
  input logic                                   write_irq_status_q,
  input logic                                   write_irq_enable_q,
  input logic                                   regs_cts_prev_q
);

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  logic        apb_setup;
  logic        apb_access;
  logic [31:0] offset;
  logic        offset_unmapped;

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign offset = 32'(paddr) & ~32'h3;
  assign offset_unmapped = !(offset inside {32'(REG_ID), 32'(REG_PARAM0), 32'(REG_PARAM1),
      32'(REG_CTRL), 32'(REG_FORMAT), 32'(REG_BAUD), 32'(REG_CMD), 32'(REG_STATUS),
      32'(REG_LEVEL), 32'(REG_RX_THRESH), 32'(REG_TX_THRESH), 32'(REG_RTS_THRESH),
      32'(REG_RX_TIMEOUT), 32'(REG_IRQ_STATUS), 32'(REG_IRQ_ENABLE), 32'(REG_RX_DATA),
      32'(REG_TX_DATA)});

  // ------------------------------------------------------ registered history
  logic                                past_run_q;
  logic                                setup_prev_q;
  logic                                write_prev_q;
  logic         [                31:0] offset_prev_q;
  logic         [                31:0] wdata_prev_q;
  logic         [                 3:0] strb_prev_q;
  logic         [  APB_ADDR_WIDTH-1:0] addr_prev_q;
  logic                                access_prev_q;
  logic                                refused_setup_q;
  logic                                refused_prev_q;
  logic                                tx_busy_prev_q;
  logic                                ab_busy_prev_q;
  logic                                tx_en_prev_q;
  logic                                ab_start_prev_q;
  logic                                rx_valid_setup_q;
  logic                                tx_full_setup_q;
  uart_ctrl_t                          ctrl_prev_q;
  uart_format_t                        format_prev_q;
  logic         [           DIV_W-1:0] baud_prev_q;
  logic         [                 8:0] rx_thresh_prev_q;
  logic         [                 8:0] tx_thresh_prev_q;
  logic         [                 8:0] rts_thresh_prev_q;
  logic         [                 7:0] rx_timeout_prev_q;
  logic         [       IRQ_COUNT-1:0] irq_enable_prev_q;
  logic         [IRQ_STICKY_COUNT-1:0] sticky_prev_q;
  logic         [IRQ_STICKY_COUNT-1:0] sticky_set_prev_q;
  logic         [       IRQ_COUNT-1:0] irq_masked_prev_q;
  ab_result_t                          result_prev_q;
  ab_cause_e                           cause_prev_q;
  logic                                cts_prev_q;

  // The refusal table, from the setup phase.
  logic                                busy;
  logic                                refused;
  logic         [IRQ_STICKY_COUNT-1:0] sticky_set;

  assign busy = ctrl_q.rx_en || ctrl_q.tx_en || tx_regs_busy || ab_regs_busy;
  assign refused = apb_setup && pwrite && (
      ((offset == 32'(REG_FORMAT) || offset == 32'(REG_BAUD)) && busy)
      || (offset == 32'(REG_CTRL) && ab_regs_busy && (pstrb[0] ? pwdata[1] : ctrl_q.tx_en))
      || (offset == 32'(REG_CMD) && pstrb[0] && pwdata[2] &&
          (ctrl_q.tx_en || tx_regs_busy || ab_regs_busy))
      || (offset == 32'(REG_TX_DATA) && fifo_regs_tx_full));

  always_comb begin
    sticky_set = '0;
    sticky_set[IRQ_RX_OVERRUN] = fifo_regs_rx_overflow;
    sticky_set[IRQ_RX_ERROR]   = rx_regs_char.valid &&
        (rx_regs_char.word.parity || rx_regs_char.word.framing || rx_regs_char.word.noise);
    sticky_set[IRQ_RX_BREAK] = rx_regs_char.valid && rx_regs_char.word.brk;
    sticky_set[IRQ_RX_TIMEOUT] = rx_regs_timeout;
    sticky_set[IRQ_AB_DONE] = ab_regs_result.valid && ab_regs_result.success;
    sticky_set[IRQ_AB_ERROR] = ab_regs_result.valid && !ab_regs_result.success;
    sticky_set[IRQ_CTS_CHANGE] = line_regs_cts != cts_prev_q;
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q        <= 1'b0;
      setup_prev_q      <= 1'b0;
      access_prev_q     <= 1'b0;
      write_prev_q      <= 1'b0;
      offset_prev_q     <= '0;
      wdata_prev_q      <= '0;
      strb_prev_q       <= '0;
      addr_prev_q       <= '0;
      refused_setup_q   <= 1'b0;
      refused_prev_q    <= 1'b0;
      tx_busy_prev_q    <= 1'b0;
      ab_busy_prev_q    <= 1'b0;
      tx_en_prev_q      <= 1'b0;
      ab_start_prev_q   <= 1'b0;
      rx_valid_setup_q  <= 1'b0;
      tx_full_setup_q   <= 1'b0;
      ctrl_prev_q       <= '0;
      format_prev_q     <= '0;
      baud_prev_q       <= '0;
      rx_thresh_prev_q  <= '0;
      tx_thresh_prev_q  <= '0;
      rts_thresh_prev_q <= '0;
      rx_timeout_prev_q <= '0;
      irq_enable_prev_q <= '0;
      sticky_prev_q     <= '0;
      sticky_set_prev_q <= '0;
      irq_masked_prev_q <= '0;
      result_prev_q     <= '0;
      cause_prev_q      <= AB_CAUSE_NONE;
      cts_prev_q        <= 1'b0;
    end else begin
      past_run_q        <= 1'b1;
      setup_prev_q      <= apb_setup;
      access_prev_q     <= apb_access;
      write_prev_q      <= pwrite;
      offset_prev_q     <= offset;
      wdata_prev_q      <= pwdata;
      strb_prev_q       <= pstrb;
      addr_prev_q       <= paddr;
      refused_setup_q   <= refused;
      refused_prev_q    <= refused_setup_q;
      tx_busy_prev_q    <= tx_regs_busy;
      ab_busy_prev_q    <= ab_regs_busy;
      tx_en_prev_q      <= ctrl_q.tx_en;
      ab_start_prev_q   <= regs_ab_start;
      rx_valid_setup_q  <= fifo_regs_rx_valid;
      tx_full_setup_q   <= fifo_regs_tx_full;
      ctrl_prev_q       <= ctrl_q;
      format_prev_q     <= format_q;
      baud_prev_q       <= baud_q;
      rx_thresh_prev_q  <= rx_thresh_q;
      tx_thresh_prev_q  <= tx_thresh_q;
      rts_thresh_prev_q <= rts_thresh_q;
      rx_timeout_prev_q <= rx_timeout_q;
      irq_enable_prev_q <= irq_enable_q;
      sticky_prev_q     <= irq_sticky_q;
      sticky_set_prev_q <= sticky_set;
      irq_masked_prev_q <= irq_status & irq_enable_q;
      result_prev_q     <= ab_regs_result;
      cause_prev_q      <= ab_cause_q;
      cts_prev_q        <= line_regs_cts;
    end
  end

  // ------------------------------------------------------------ environment
  // An APB4 requester: an access phase follows every setup phase with the
  // same address, direction, data and strobes; none without a setup.
  // The units' proved rules, as the register file sees them.
  always_comb begin
    if (presetn && formal_started_q) begin
      assume (apb_access == (past_run_q && setup_prev_q));
      if (apb_access) begin
        assume (pwrite == write_prev_q && paddr == addr_prev_q && pwdata == wdata_prev_q &&
                pstrb == strb_prev_q);
      end
      if (past_run_q && tx_regs_busy && !tx_busy_prev_q) assume (tx_en_prev_q);
      if (past_run_q && ab_regs_busy && !ab_busy_prev_q) assume (ab_start_prev_q);
      if (!past_run_q) assume (!tx_regs_busy && !ab_regs_busy);
    end
    if (ab_regs_result.valid) assume (ab_regs_busy);
    if (ab_regs_result.valid && ab_regs_result.success) begin
      assume (ab_regs_result.divisor >= DIV_MIN);
    end
    if (ab_regs_result.valid && !ab_regs_result.success) begin
      assume (ab_regs_result.cause != AB_CAUSE_NONE);
    end
    assume (fifo_regs_rx_valid == (fifo_regs_rx_level != '0));
    assume (fifo_regs_rx_full == (int'(fifo_regs_rx_level) == RX_FIFO_DEPTH));
    assume (int'(fifo_regs_rx_level) <= RX_FIFO_DEPTH);
    assume (fifo_regs_tx_valid == (fifo_regs_tx_level != '0));
    assume (fifo_regs_tx_full == (int'(fifo_regs_tx_level) == TX_FIFO_DEPTH));
    assume (int'(fifo_regs_tx_level) <= TX_FIFO_DEPTH);
  end

  // --------------------------------------------------------- written values
  logic [31:0] mask;
  logic        accepted;
  logic        write_to;
  logic [31:0] ctrl_merged;
  logic [31:0] baud_merged;
  logic [31:0] format_merged;
  logic [ 8:0] rx_thresh_merged;
  logic [ 8:0] tx_thresh_merged;
  logic [ 8:0] rts_thresh_merged;
  logic [31:0] other_merged;

  assign mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign write_to = apb_access && pwrite && !refused_setup_q;
  assign ctrl_merged = (32'(ctrl_q) & ~mask) | (pwdata & mask);
  assign baud_merged = (32'(baud_q) & ~mask) | (pwdata & mask);
  assign format_merged = ({22'b0, format_q.ab_restart, format_q.ab_mode, 1'b0, format_q.loopback,
                           format_q.parity, format_q.stop2, format_q.data_bits} & ~mask)
      | (pwdata & mask);
  assign rx_thresh_merged = 9'((32'(rx_thresh_q) & ~mask) | (pwdata & mask));
  assign tx_thresh_merged = 9'((32'(tx_thresh_q) & ~mask) | (pwdata & mask));
  assign rts_thresh_merged = 9'((32'(rts_thresh_q) & ~mask) | (pwdata & mask));
  // RX_TIMEOUT or IRQ_ENABLE, whichever the access addresses.
  assign other_merged = (((offset == 32'(REG_RX_TIMEOUT)) ? 32'(rx_timeout_q) : 32'(irq_enable_q))
                         & ~mask) | (pwdata & mask);

  function automatic logic [8:0] clamped(input logic [8:0] value, input logic [8:0] lowest,
                                         input logic [8:0] highest);
    return (value < lowest) ? lowest : (value > highest) ? highest : value;
  endfunction

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      // APB response: pready and pslverr from the setup phase, 0 outside access.
      p_pready_is_access : assert (pready == apb_access);
      p_pslverr_rule : assert (pslverr == (apb_access && (refused_setup_q || offset_unmapped)));
      p_prdata_zero_outside_access : assert (apb_access || prdata == '0);
      // Commands and FIFO strobes: in the access phase of their own access.
      p_rx_flush :
      assert (regs_rx_flush == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[0]));
      p_tx_flush :
      assert (regs_tx_flush == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[1]));
      p_ab_start :
      assert (regs_ab_start == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[2]));
      p_ab_stop :
      assert (regs_ab_stop == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[3] && !pwdata[2]));
      p_tx_push :
      assert (regs_tx_push.valid == (write_to && offset == 32'(REG_TX_DATA) && pstrb[0]) &&
              (!regs_tx_push.valid || regs_tx_push.data == pwdata[7:0]));
      p_rx_pop :
      assert (regs_rx_pop == (apb_access && !pwrite && offset == 32'(REG_RX_DATA) && rx_valid_setup_q));
      // The detector never runs under an enabled or busy transmitter.
      p_detector_exclusive : assert (!(ab_regs_busy && (ctrl_q.tx_en || tx_regs_busy)));
      // Level sources and clamps.
      p_tx_empty : assert (irq_status[IRQ_TX_EMPTY] == (!fifo_regs_tx_valid && !tx_regs_busy));
      p_sticky_status : assert (irq_status[IRQ_STICKY_COUNT-1:0] == irq_sticky_q);
      p_baud_int_nonzero : assert (baud_q >= DIV_MIN);
      p_rx_thresh_range : assert (rx_thresh_q >= 9'd1 && int'(rx_thresh_q) <= RX_FIFO_DEPTH);
      p_tx_thresh_range : assert (int'(tx_thresh_q) <= TX_FIFO_DEPTH - 1);
      p_rts_thresh_range : assert (rts_thresh_q >= 9'd1 && int'(rts_thresh_q) <= RX_FIFO_DEPTH);
      p_parity_code : assert (format_q.parity <= PARITY_SPACE);
      // Induction invariants: the access-phase write strobes.
      p_write_strobes :
      assert (write_ctrl_q == (write_to && offset == 32'(REG_CTRL)) &&
              write_format_q == (write_to && offset == 32'(REG_FORMAT)) &&
              write_baud_q == (write_to && offset == 32'(REG_BAUD)) &&
              write_rx_thresh_q == (write_to && offset == 32'(REG_RX_THRESH)) &&
              write_tx_thresh_q == (write_to && offset == 32'(REG_TX_THRESH)) &&
              write_rts_thresh_q == (write_to && offset == 32'(REG_RTS_THRESH)) &&
              write_rx_timeout_q == (write_to && offset == 32'(REG_RX_TIMEOUT)) &&
              write_irq_status_q == (write_to && offset == 32'(REG_IRQ_STATUS)) &&
              write_irq_enable_q == (write_to && offset == 32'(REG_IRQ_ENABLE)));
      p_history : assert (!past_run_q || cts_prev_q == regs_cts_prev_q);
      if (apb_access) begin
        p_refused_setup : assert (!refused_setup_q || (pwrite && !offset_unmapped));
      end else begin
        p_no_refusal_outside : assert (!refused_setup_q);
      end
    end
  end

  // Merged values of the access phase, for the register's next value.
  logic [31:0] ctrl_merged_prev_q;
  logic [31:0] baud_merged_prev_q;
  logic [31:0] format_merged_prev_q;
  logic [ 8:0] rx_thresh_merged_prev_q;
  logic [ 8:0] tx_thresh_merged_prev_q;
  logic [ 8:0] rts_thresh_merged_prev_q;
  logic [31:0] merged_prev_q;

  always_ff @(posedge pclk) begin
    ctrl_merged_prev_q       <= ctrl_merged;
    baud_merged_prev_q       <= baud_merged;
    format_merged_prev_q     <= format_merged;
    rx_thresh_merged_prev_q  <= rx_thresh_merged;
    tx_thresh_merged_prev_q  <= tx_thresh_merged;
    rts_thresh_merged_prev_q <= rts_thresh_merged;
    merged_prev_q            <= other_merged;
  end

  // Over the cycle before: each register changes only by an accepted
  // write to it, with the merged and clamped value.
  logic last_write;
  assign last_write = access_prev_q && write_prev_q && !refused_prev_q;

  always_comb begin
    if (presetn && past_run_q) begin
      if (last_write && offset_prev_q == 32'(REG_CTRL)) begin
        p_ctrl_written : assert (ctrl_q == uart_ctrl_t'(8'(ctrl_merged_prev_q)));
      end else begin
        p_ctrl_held : assert (ctrl_q == ctrl_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_FORMAT)) begin
        p_format_written :
        assert (format_q.data_bits == format_merged_prev_q[1:0] &&
                                   format_q.stop2 == format_merged_prev_q[2] &&
                                   format_q.parity == ((format_merged_prev_q[5:3] > 3'(PARITY_SPACE)) ?
                                       PARITY_NONE : parity_e'(format_merged_prev_q[5:3])) &&
                                   format_q.loopback == format_merged_prev_q[6] &&
                                   format_q.ab_mode == ab_mode_e'(format_merged_prev_q[8]) &&
                                   format_q.ab_restart == format_merged_prev_q[9]);
      end else begin
        p_format_held : assert (format_q == format_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_BAUD)) begin
        p_baud_written :
        assert (baud_q == ((baud_merged_prev_q[19:4] == '0) ? DIV_MIN : DIV_W'(baud_merged_prev_q)));
      end else if (result_prev_q.valid && result_prev_q.success) begin
        p_baud_installed : assert (baud_q == result_prev_q.divisor);
      end else begin
        p_baud_held : assert (baud_q == baud_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_RX_THRESH)) begin
        p_rx_thresh_written :
        assert (rx_thresh_q == clamped(rx_thresh_merged_prev_q, 9'd1, 9'(RX_FIFO_DEPTH)));
      end else begin
        p_rx_thresh_held : assert (rx_thresh_q == rx_thresh_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_TX_THRESH)) begin
        p_tx_thresh_written :
        assert (tx_thresh_q == clamped(tx_thresh_merged_prev_q, 9'd0, 9'(TX_FIFO_DEPTH - 1)));
      end else begin
        p_tx_thresh_held : assert (tx_thresh_q == tx_thresh_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_RTS_THRESH)) begin
        p_rts_thresh_written :
        assert (rts_thresh_q == clamped(rts_thresh_merged_prev_q, 9'd1, 9'(RX_FIFO_DEPTH)));
      end else begin
        p_rts_thresh_held : assert (rts_thresh_q == rts_thresh_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_RX_TIMEOUT)) begin
        p_rx_timeout_written : assert (rx_timeout_q == 8'(merged_prev_q));
      end else begin
        p_rx_timeout_held : assert (rx_timeout_q == rx_timeout_prev_q);
      end
      if (last_write && offset_prev_q == 32'(REG_IRQ_ENABLE)) begin
        p_irq_enable_written : assert (irq_enable_q == IRQ_COUNT'(merged_prev_q));
      end else begin
        p_irq_enable_held : assert (irq_enable_q == irq_enable_prev_q);
      end
      // W1C: set by the event in the cycle before, cleared only by a 1
      // written with pstrb[0]; a set in the cycle of the clear wins.
      p_sticky_rule :
      assert (irq_sticky_q == (sticky_set_prev_q | (sticky_prev_q &
              ~((last_write && offset_prev_q == 32'(REG_IRQ_STATUS) && strb_prev_q[0]) ?
                IRQ_STICKY_COUNT'(wdata_prev_q) : '0))));
      p_irq_is_registered : assert (irq_o == (irq_masked_prev_q != '0));
      // AB_CAUSE: set by an error, unchanged by a success.
      p_cause_rule :
      assert (ab_cause_q == ((result_prev_q.valid && !result_prev_q.success) ? result_prev_q.cause :
                                                                               cause_prev_q));
    end
  end

endmodule

bind uart_apb_regs uart_apb_regs_formal #(
  .RX_FIFO_DEPTH (RX_FIFO_DEPTH),
  .TX_FIFO_DEPTH (TX_FIFO_DEPTH),
  .APB_ADDR_WIDTH(APB_ADDR_WIDTH)
) u_apb_regs_formal (
  .pclk                 (pclk),
  .presetn              (presetn),
  .psel                 (psel),
  .penable              (penable),
  .pwrite               (pwrite),
  .paddr                (paddr),
  .pwdata               (pwdata),
  .pstrb                (pstrb),
  .prdata               (prdata),
  .pready               (pready),
  .pslverr              (pslverr),
  .fifo_regs_rx_valid   (fifo_regs_rx_valid),
  .fifo_regs_rx_full    (fifo_regs_rx_full),
  .fifo_regs_rx_level   (fifo_regs_rx_level),
  .fifo_regs_rx_overflow(fifo_regs_rx_overflow),
  .fifo_regs_tx_valid   (fifo_regs_tx_valid),
  .fifo_regs_tx_full    (fifo_regs_tx_full),
  .fifo_regs_tx_level   (fifo_regs_tx_level),
  .rx_regs_char         (rx_regs_char),
  .rx_regs_timeout      (rx_regs_timeout),
  .tx_regs_busy         (tx_regs_busy),
  .ab_regs_result       (ab_regs_result),
  .ab_regs_busy         (ab_regs_busy),
  .line_regs_cts        (line_regs_cts),
  .regs_rx_pop          (regs_rx_pop),
  .regs_rx_flush        (regs_rx_flush),
  .regs_tx_push         (regs_tx_push),
  .regs_tx_flush        (regs_tx_flush),
  .regs_ab_start        (regs_ab_start),
  .regs_ab_stop         (regs_ab_stop),
  .ctrl_q               (ctrl_q),
  .format_q             (format_q),
  .baud_q               (baud_q),
  .rx_thresh_q          (rx_thresh_q),
  .tx_thresh_q          (tx_thresh_q),
  .rts_thresh_q         (rts_thresh_q),
  .rx_timeout_q         (rx_timeout_q),
  .irq_enable_q         (irq_enable_q),
  .irq_sticky_q         (irq_sticky_q),
  .irq_status           (irq_status),
  .irq_o                (irq_o),
  .ab_cause_q           (ab_cause_q),
  .write_ctrl_q         (write_ctrl_q),
  .write_format_q       (write_format_q),
  .write_baud_q         (write_baud_q),
  .write_rx_thresh_q    (write_rx_thresh_q),
  .write_tx_thresh_q    (write_tx_thresh_q),
  .write_rts_thresh_q   (write_rts_thresh_q),
  .write_rx_timeout_q   (write_rx_timeout_q),
  .write_irq_status_q   (write_irq_status_q),
  .write_irq_enable_q   (write_irq_enable_q),
  .regs_cts_prev_q      (cts_prev_q)
);
