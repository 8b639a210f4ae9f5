// Cover points of uart_apb_regs for the coverage target: every offset read
// and every writable one written, strobes, unmapped and read-only offsets,
// each refusal, W1C with a set, each clamp, RX_DATA while empty, the t + 2
// read of a new character; RTS, CTS_CHANGE and DMA at their thresholds.
module uart_apb_regs_cover
  import uart_pkg::*;
(
  input logic                        pclk,
  input logic                        presetn,
  input logic                        apb_setup,
  input logic                        apb_read_setup,
  input logic                        apb_write_setup,
  input logic            [     31:0] apb_offset,
  input logic                        offset_mapped,
  input logic            [      3:0] pstrb,
  input logic            [     31:0] pwdata,
  input logic                        setting_write_refused,
  input logic                        ctrl_write_refused,
  input logic                        cmd_write_refused,
  input logic                        tx_write_refused,
  input logic                        offset_format,
  input logic                        offset_baud,
  input logic            [      6:0] irq_sticky_set,
  input logic            [      6:0] irq_sticky_clear,
  input logic                        write_format_q,
  input logic                        write_baud_q,
  input logic                        write_rx_thresh_q,
  input logic                        write_tx_thresh_q,
  input logic                        write_rts_thresh_q,
  input logic            [DIV_W-1:0] baud_merged,
  input logic            [      8:0] rx_thresh_merged,
  input logic            [      8:0] tx_thresh_merged,
  input logic            [      8:0] rts_thresh_merged,
  input logic            [      8:0] rx_thresh_q,
  input logic            [      8:0] tx_thresh_q,
  input logic            [      8:0] rts_thresh_q,
  input logic            [      8:0] rx_level_next,
  input logic            [      8:0] tx_level_next,
  input logic            [      8:0] rx_thresh_max,
  input logic            [      8:0] tx_thresh_max,
  input uart_ctrl_t                  ctrl_q,
  input logic                        fifo_regs_rx_valid,
  input rx_char_strobe_t             rx_regs_char,
  input logic                        line_regs_cts,
  input logic                        cts_prev_q
);

  logic rx_char_prev_q;
  logic rx_empty_prev_q;
  logic rts_auto_on;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      rx_char_prev_q  <= 1'b0;
      rx_empty_prev_q <= 1'b1;
    end else begin
      rx_char_prev_q  <= rx_regs_char.valid;
      rx_empty_prev_q <= !fifo_regs_rx_valid;
    end
  end

  assign rts_auto_on = ctrl_q.rts_auto && ctrl_q.rx_en;

  // A read of every offset, a write of every writable one.
  c_regs_read_id :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_ID));
  c_regs_read_param0 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_PARAM0));
  c_regs_read_param1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_PARAM1));
  c_regs_read_ctrl :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_CTRL));
  c_regs_read_format :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_FORMAT));
  c_regs_read_baud :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_BAUD));
  c_regs_read_cmd :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_CMD));
  c_regs_read_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_STATUS));
  c_regs_read_level :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_LEVEL));
  c_regs_read_rx_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_RX_THRESH));
  c_regs_read_tx_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_TX_THRESH));
  c_regs_read_rts_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_RTS_THRESH));
  c_regs_read_rx_timeout :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_RX_TIMEOUT));
  c_regs_read_irq_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_IRQ_STATUS));
  c_regs_read_irq_enable :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_IRQ_ENABLE));
  c_regs_read_rx_data :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_RX_DATA) && fifo_regs_rx_valid);
  c_regs_read_tx_data :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_TX_DATA));
  c_regs_write_ctrl :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_CTRL));
  c_regs_write_format :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_FORMAT));
  c_regs_write_baud :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_BAUD));
  c_regs_write_cmd :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_CMD));
  c_regs_write_rx_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_RX_THRESH));
  c_regs_write_tx_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_TX_THRESH));
  c_regs_write_rts_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_RTS_THRESH));
  c_regs_write_rx_timeout :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_RX_TIMEOUT));
  c_regs_write_irq_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_IRQ_STATUS));
  c_regs_write_irq_enable :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_IRQ_ENABLE));
  c_regs_write_tx_data :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_TX_DATA) && !tx_write_refused);
  c_regs_write_read_only :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset inside {32'(REG_ID), 32'(REG_PARAM0), 32'(REG_PARAM1),
                                          32'(REG_STATUS), 32'(REG_LEVEL), 32'(REG_RX_DATA)});
  c_regs_partial_strobes :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && offset_mapped && pstrb != 4'h0 && pstrb != 4'hF);
  c_regs_unmapped_read :
  cover property (@(posedge pclk) disable iff (!presetn) apb_read_setup && !offset_mapped);
  c_regs_unmapped_write :
  cover property (@(posedge pclk) disable iff (!presetn) apb_write_setup && !offset_mapped);

  // Refusals.
  c_regs_refused_format :
  cover property (@(posedge pclk) disable iff (!presetn) setting_write_refused && offset_format);
  c_regs_refused_baud :
  cover property (@(posedge pclk) disable iff (!presetn) setting_write_refused && offset_baud);
  c_regs_refused_ctrl :
  cover property (@(posedge pclk) disable iff (!presetn) ctrl_write_refused);
  c_regs_refused_cmd :
  cover property (@(posedge pclk) disable iff (!presetn) cmd_write_refused);
  c_regs_refused_tx_data :
  cover property (@(posedge pclk) disable iff (!presetn) tx_write_refused);

  c_regs_w1c_with_set :
  cover property (@(posedge pclk) disable iff (!presetn) |(irq_sticky_set & irq_sticky_clear));

  // Clamps, on the merged value.
  c_regs_clamp_baud_int_zero :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_baud_q && baud_merged[DIV_W-1:DIV_FRAC_W] == '0);
  c_regs_clamp_parity_code :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_format_q && pstrb[0] && pwdata[5:3] > 3'(PARITY_SPACE));
  c_regs_clamp_rx_thresh_zero :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_rx_thresh_q && rx_thresh_merged == '0);
  c_regs_clamp_rx_thresh_high :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_rx_thresh_q && rx_thresh_merged > rx_thresh_max);
  c_regs_clamp_tx_thresh_high :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_tx_thresh_q && tx_thresh_merged > tx_thresh_max);
  c_regs_clamp_rts_thresh_zero :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_rts_thresh_q && rts_thresh_merged == '0);
  c_regs_clamp_rts_thresh_high :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_rts_thresh_q && rts_thresh_merged > rx_thresh_max);

  c_regs_rx_data_empty :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_RX_DATA) && !fifo_regs_rx_valid);
  // STATUS read in t + 2: the character strobe in t + 1 found the FIFO empty.
  c_regs_rx_latency_t2 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_STATUS) && fifo_regs_rx_valid && rx_char_prev_q
    && rx_empty_prev_q);

  // Flow control and DMA at their thresholds.
  c_rts_deassert_at_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    rts_auto_on && rx_level_next == rts_thresh_q);
  c_rts_assert_below_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    rts_auto_on && rx_level_next == rts_thresh_q - 9'd1 && rx_level_next != '0);
  c_cts_change :
  cover property (@(posedge pclk) disable iff (!presetn) line_regs_cts != cts_prev_q);
  c_dma_rx_at_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    ctrl_q.dma_rx_en && rx_level_next == rx_thresh_q);
  c_dma_rx_below_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    ctrl_q.dma_rx_en && rx_level_next == rx_thresh_q - 9'd1);
  c_dma_tx_at_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    ctrl_q.dma_tx_en && tx_level_next == tx_thresh_q);
  c_dma_tx_above_thresh :
  cover property (@(posedge pclk) disable iff (!presetn)
    ctrl_q.dma_tx_en && tx_level_next == tx_thresh_q + 9'd1);

endmodule

bind uart_apb_regs uart_apb_regs_cover u_apb_regs_cover (
  .pclk                 (pclk),
  .presetn              (presetn),
  .apb_setup            (apb_setup),
  .apb_read_setup       (apb_read_setup),
  .apb_write_setup      (apb_write_setup),
  .apb_offset           (apb_offset),
  .offset_mapped        (offset_mapped),
  .pstrb                (pstrb),
  .pwdata               (pwdata),
  .setting_write_refused(setting_write_refused),
  .ctrl_write_refused   (ctrl_write_refused),
  .cmd_write_refused    (cmd_write_refused),
  .tx_write_refused     (tx_write_refused),
  .offset_format        (offset_format),
  .offset_baud          (offset_baud),
  .irq_sticky_set       (irq_sticky_set),
  .irq_sticky_clear     (irq_sticky_clear),
  .write_format_q       (write_format_q),
  .write_baud_q         (write_baud_q),
  .write_rx_thresh_q    (write_rx_thresh_q),
  .write_tx_thresh_q    (write_tx_thresh_q),
  .write_rts_thresh_q   (write_rts_thresh_q),
  .baud_merged          (baud_merged),
  .rx_thresh_merged     (rx_thresh_merged),
  .tx_thresh_merged     (tx_thresh_merged),
  .rts_thresh_merged    (rts_thresh_merged),
  .rx_thresh_q          (rx_thresh_q),
  .tx_thresh_q          (tx_thresh_q),
  .rts_thresh_q         (rts_thresh_q),
  .rx_level_next        (rx_level_next),
  .tx_level_next        (tx_level_next),
  .rx_thresh_max        (RX_THRESH_MAX),
  .tx_thresh_max        (TX_THRESH_MAX),
  .ctrl_q               (ctrl_q),
  .fifo_regs_rx_valid   (fifo_regs_rx_valid),
  .rx_regs_char         (rx_regs_char),
  .line_regs_cts        (line_regs_cts),
  .cts_prev_q           (cts_prev_q)
);
