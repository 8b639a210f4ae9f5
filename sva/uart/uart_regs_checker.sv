// Bound assertions for uart_apb_regs: RTS by its rule (auto-RTS on the
// next-cycle RX level against RTS_THRESH, else software RTS; deasserted in
// loopback), from a flop; BAUD changes only by a write while not busy or a
// detector install; and the counterparts of its formal proof: pslverr by
// the refusal table, refused writes change nothing, registers change only
// by accepted writes with merging and clamps, command strobes, W1C, the
// detector never with TX_EN or TX_BUSY, TX_EMPTY.
module uart_regs_checker
  import uart_pkg::*;
#(
  parameter int unsigned RX_FIFO_DEPTH  = 16,
  parameter int unsigned TX_FIFO_DEPTH  = 16,
  parameter int unsigned APB_ADDR_WIDTH = 12
) (
  input logic                                   pclk,
  input logic                                   presetn,
  input uart_ctrl_t                             ctrl_q,
  input uart_format_t                           format_q,
  input logic            [                 8:0] rts_thresh_q,
  input logic            [                 8:0] rx_level_next,
  input logic            [           DIV_W-1:0] baud_q,
  input logic                                   write_baud_q,
  input ab_result_t                             ab_regs_result,
  input logic                                   uart_rts_n_o,
  input logic                                   tx_regs_busy,
  input logic                                   ab_regs_busy,
  input logic                                   psel,
  input logic                                   penable,
  input logic                                   pwrite,
  input logic            [  APB_ADDR_WIDTH-1:0] paddr,
  input logic            [                31:0] pwdata,
  input logic            [                 3:0] pstrb,
  input logic                                   pslverr,
  input logic                                   fifo_regs_tx_full,
  input logic                                   fifo_regs_tx_valid,
  input logic                                   fifo_regs_rx_valid,
  input logic                                   fifo_regs_rx_overflow,
  input rx_char_strobe_t                        rx_regs_char,
  input logic                                   rx_regs_timeout,
  input logic                                   line_regs_cts,
  input logic                                   regs_rx_pop,
  input logic                                   regs_rx_flush,
  input tx_push_t                               regs_tx_push,
  input logic                                   regs_tx_flush,
  input logic                                   regs_ab_start,
  input logic                                   regs_ab_stop,
  input logic            [                 8:0] rx_thresh_q,
  input logic            [                 8:0] tx_thresh_q,
  input logic            [                 7:0] rx_timeout_q,
  input logic            [       IRQ_COUNT-1:0] irq_enable_q,
  input logic            [IRQ_STICKY_COUNT-1:0] irq_sticky_q,
  input logic            [       IRQ_COUNT-1:0] irq_status,
  input logic                                   irq_o,
  input ab_cause_e                              ab_cause_q,
  input logic                                   cts_prev_q
);

  logic rts_rule;

  assign rts_rule = ctrl_q.rts_auto ? (ctrl_q.rx_en && (rx_level_next < rts_thresh_q)) : ctrl_q.rts;

  a_rts_rule :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> uart_rts_n_o == $past(
    !rts_rule || format_q.loopback
  ))
  else $error("uart_rts_n_o not the registered RTS rule");

  a_baud_changes_only_by_write_or_install :
  assert property (@(posedge pclk) disable iff (!presetn) baud_q != $past(
    baud_q
  ) |-> $past(
    write_baud_q || (ab_regs_result.valid && ab_regs_result.success)
  ))
  else $error("BAUD changed without a write or a detector install");

  // The property above accepts any accepted write; this one adds the
  // refusal rule: a BAUD change other than an install comes from a write
  // whose setup phase (two cycles before the new value shows) found the
  // port not BUSY (RX_EN, TX_EN, TX_BUSY and AB_BUSY all 0).
  a_baud_write_only_when_idle :
  assert property (@(posedge pclk) disable iff (!presetn) baud_q != $past(
    baud_q
  ) && !$past(
    ab_regs_result.valid && ab_regs_result.success
  ) |-> !$past(
    ctrl_q.rx_en || ctrl_q.tx_en || tx_regs_busy || ab_regs_busy, 2
  ))
  else $error("BAUD changed by a write while the port was busy");

  // ----------------------------------------------- counterparts of the proof
  logic                        apb_setup;
  logic                        apb_access;
  logic [                31:0] offset;
  logic                        offset_unmapped;
  logic                        busy;
  logic                        refused;
  logic                        refused_setup_q;
  logic                        rx_valid_setup_q;
  logic                        write_to;
  logic                        install;
  logic [                31:0] mask;
  logic [IRQ_STICKY_COUNT-1:0] sticky_set;
  logic [IRQ_STICKY_COUNT-1:0] sticky_clear;

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign offset = 32'(paddr) & ~32'h3;
  assign offset_unmapped = !(offset inside {32'(REG_ID), 32'(REG_PARAM0), 32'(REG_PARAM1),
      32'(REG_CTRL), 32'(REG_FORMAT), 32'(REG_BAUD), 32'(REG_CMD), 32'(REG_STATUS),
      32'(REG_LEVEL), 32'(REG_RX_THRESH), 32'(REG_TX_THRESH), 32'(REG_RTS_THRESH),
      32'(REG_RX_TIMEOUT), 32'(REG_IRQ_STATUS), 32'(REG_IRQ_ENABLE), 32'(REG_RX_DATA),
      32'(REG_TX_DATA)});
  assign busy = ctrl_q.rx_en || ctrl_q.tx_en || tx_regs_busy || ab_regs_busy;
  // The refusal table, on the setup phase.
  assign refused = apb_setup && pwrite && (
      ((offset == 32'(REG_FORMAT) || offset == 32'(REG_BAUD)) && busy)
      || (offset == 32'(REG_CTRL) && ab_regs_busy && (pstrb[0] ? pwdata[1] : ctrl_q.tx_en))
      || (offset == 32'(REG_CMD) && pstrb[0] && pwdata[2] &&
          (ctrl_q.tx_en || tx_regs_busy || ab_regs_busy))
      || (offset == 32'(REG_TX_DATA) && fifo_regs_tx_full));
  assign write_to = apb_access && pwrite && !refused_setup_q;
  assign install = ab_regs_result.valid && ab_regs_result.success;
  assign mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always_comb begin
    sticky_set = '0;
    sticky_set[IRQ_RX_OVERRUN] = fifo_regs_rx_overflow;
    sticky_set[IRQ_RX_ERROR]   = rx_regs_char.valid &&
        (rx_regs_char.word.parity || rx_regs_char.word.framing || rx_regs_char.word.noise);
    sticky_set[IRQ_RX_BREAK] = rx_regs_char.valid && rx_regs_char.word.brk;
    sticky_set[IRQ_RX_TIMEOUT] = rx_regs_timeout;
    sticky_set[IRQ_AB_DONE] = install;
    sticky_set[IRQ_AB_ERROR] = ab_regs_result.valid && !ab_regs_result.success;
    sticky_set[IRQ_CTS_CHANGE] = line_regs_cts != cts_prev_q;
    sticky_clear = (write_to && offset == 32'(REG_IRQ_STATUS) && pstrb[0]) ?
        IRQ_STICKY_COUNT'(pwdata) : '0;
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      refused_setup_q  <= 1'b0;
      rx_valid_setup_q <= 1'b0;
    end else begin
      refused_setup_q  <= refused;
      rx_valid_setup_q <= fifo_regs_rx_valid;
    end
  end

  function automatic logic [8:0] clamped(input logic [31:0] value, input logic [8:0] lowest,
                                         input logic [8:0] highest);
    logic [8:0] field;
    field = 9'(value);
    return (field < lowest) ? lowest : (field > highest) ? highest : field;
  endfunction

  a_pslverr_rule :
  assert property (@(posedge pclk) disable iff (!presetn) apb_setup |=> pslverr == $past(
    offset_unmapped || refused
  ))
  else
    $error("pslverr %b, refusal table and map say %b", pslverr, $past(offset_unmapped || refused));

  a_refused_no_command :
  assert property (@(posedge pclk) disable iff (!presetn)
    refused |=> !regs_rx_flush && !regs_tx_flush && !regs_ab_start && !regs_ab_stop &&
      !regs_tx_push.valid)
  else $error("a refused write made a command or a push");

  a_command_strobes :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_rx_flush == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[0]) &&
    regs_tx_flush == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[1]) &&
    regs_ab_start == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[2]) &&
    regs_ab_stop == (write_to && offset == 32'(REG_CMD) && pstrb[0] && pwdata[3] && !pwdata[2]))
  else $error("CMD strobes not those of the access phase of an accepted CMD write");

  a_fifo_strobes :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_tx_push.valid == (write_to && offset == 32'(REG_TX_DATA) && pstrb[0]) &&
    (!regs_tx_push.valid || regs_tx_push.data == pwdata[7:0]) &&
    regs_rx_pop == (apb_access && !pwrite && offset == 32'(REG_RX_DATA) && rx_valid_setup_q))
  else $error("TX push or RX pop not those of the access phase of its own access");

  a_ctrl_written :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> ctrl_q == ($past(
    write_to && offset == 32'(REG_CTRL)
  ) ? uart_ctrl_t'(8'($past(
    (32'(ctrl_q) & ~mask) | (pwdata & mask)
  ))) : $past(
    ctrl_q
  )))
  else $error("CTRL changed other than by an accepted write, or not to the merged value");

  // FORMAT: merged on its register layout, a parity code above space stored as none.
  logic [31:0] format_word;
  logic [31:0] format_merged;
  assign format_word = 32'({
    format_q.ab_restart,
    format_q.ab_mode,
    1'b0,
    format_q.loopback,
    3'(format_q.parity),
    format_q.stop2,
    format_q.data_bits
  });
  assign format_merged = (format_word & ~mask) | (pwdata & mask);

  a_format_written :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> ($past(
    write_to && offset == 32'(REG_FORMAT)
  ) ? (format_q.data_bits == $past(
    format_merged[1:0]
  ) && format_q.stop2 == $past(
    format_merged[2]
  ) && 3'(format_q.parity) == (($past(
    format_merged[5:3]
  ) > 3'(PARITY_SPACE)) ? 3'(PARITY_NONE) : $past(
    format_merged[5:3]
  )) && format_q.loopback == $past(
    format_merged[6]
  ) && format_q.ab_mode == ab_mode_e'($past(
    format_merged[8]
  )) && format_q.ab_restart == $past(
    format_merged[9]
  )) : format_q == $past(
    format_q
  )))
  else $error("FORMAT not its merged write, or changed without one");

  a_baud_written :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> baud_q == ($past(
    write_to && offset == 32'(REG_BAUD)
  ) ? (($past(
    (32'(baud_q) & ~mask) | (pwdata & mask)
  ) & 32'hF_FFF0) == 0 ? DIV_MIN : DIV_W'($past(
    (32'(baud_q) & ~mask) | (pwdata & mask)
  ))) : $past(
    install
  ) ? $past(
    ab_regs_result.divisor
  ) : $past(
    baud_q
  )))
  else $error("BAUD not the merged write, the install or unchanged");

  a_thresholds_written :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> rx_thresh_q == ($past(
    write_to && offset == 32'(REG_RX_THRESH)
  ) ? clamped(
    $past((32'(rx_thresh_q) & ~mask) | (pwdata & mask)), 9'd1, 9'(RX_FIFO_DEPTH)
  ) : $past(
    rx_thresh_q
  )) && tx_thresh_q == ($past(
    write_to && offset == 32'(REG_TX_THRESH)
  ) ? clamped(
    $past((32'(tx_thresh_q) & ~mask) | (pwdata & mask)), 9'd0, 9'(TX_FIFO_DEPTH - 1)
  ) : $past(
    tx_thresh_q
  )) && rts_thresh_q == ($past(
    write_to && offset == 32'(REG_RTS_THRESH)
  ) ? clamped(
    $past((32'(rts_thresh_q) & ~mask) | (pwdata & mask)), 9'd1, 9'(RX_FIFO_DEPTH)
  ) : $past(
    rts_thresh_q
  )))
  else $error("a threshold not its clamped merged write, or changed without one");

  a_others_written :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> rx_timeout_q == ($past(
    write_to && offset == 32'(REG_RX_TIMEOUT)
  ) ? 8'($past(
    (32'(rx_timeout_q) & ~mask) | (pwdata & mask)
  )) : $past(
    rx_timeout_q
  )) && irq_enable_q == ($past(
    write_to && offset == 32'(REG_IRQ_ENABLE)
  ) ? IRQ_COUNT'($past(
    (32'(irq_enable_q) & ~mask) | (pwdata & mask)
  )) : $past(
    irq_enable_q
  )))
  else $error("RX_TIMEOUT or IRQ_ENABLE not its merged write, or changed without one");

  a_sticky_rule :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> irq_sticky_q == $past(
    sticky_set | (irq_sticky_q & ~sticky_clear)
  ))
  else $error("IRQ_STATUS sticky bits %b not set by events and cleared by W1C", irq_sticky_q);

  a_irq_registered :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> irq_o == ($past(
    irq_status & irq_enable_q
  ) != '0))
  else $error("irq_o not the registered OR of the enabled sources");

  a_cause_rule :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> ab_cause_q == ($past(
    ab_regs_result.valid && !ab_regs_result.success
  ) ? $past(
    ab_regs_result.cause
  ) : $past(
    ab_cause_q
  )))
  else $error("AB_CAUSE not the last error's cause");

  a_detector_exclusive :
  assert property (@(posedge pclk) disable iff (!presetn)
    !(ab_regs_busy && (ctrl_q.tx_en || tx_regs_busy)))
  else $error("the detector runs with TX_EN or TX_BUSY");

  a_tx_empty :
  assert property (@(posedge pclk) disable iff (!presetn)
    irq_status[IRQ_TX_EMPTY] == (!fifo_regs_tx_valid && !tx_regs_busy))
  else $error("TX_EMPTY not the TX FIFO empty and the transmitter idle");

endmodule

bind uart_apb_regs uart_regs_checker #(
  .RX_FIFO_DEPTH (RX_FIFO_DEPTH),
  .TX_FIFO_DEPTH (TX_FIFO_DEPTH),
  .APB_ADDR_WIDTH(APB_ADDR_WIDTH)
) u_checker (.*);
