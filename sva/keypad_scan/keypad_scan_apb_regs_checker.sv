// Bound checker of keypad_scan_apb_regs, the properties of its formal proof
// (the specification's Formal proofs): responses registered from the setup
// phase, PSLVERR exactly for an unmapped offset or a refused TIMING write, no
// register or strobe changing outside the access phase that writes it, the
// clamps, and W1C sticky interrupt bits set after their event.
module keypad_scan_apb_regs_checker
  import keypad_scan_pkg::*;
#(
  parameter  int unsigned APB_ADDR_WIDTH = 12,
  parameter  int unsigned FIFO_DEPTH     = 16,
  localparam int unsigned LEVEL_W        = $clog2(FIFO_DEPTH + 1)
) (
  input logic                                pclk,
  input logic                                presetn,
  input logic                                psel,
  input logic                                penable,
  input logic                                pwrite,
  input logic           [APB_ADDR_WIDTH-1:0] paddr,
  input logic           [              31:0] pwdata,
  input logic           [               3:0] pstrb,
  input logic           [              31:0] prdata,
  input logic                                pready,
  input logic                                pslverr,
  input kp_seq_status_t                      seq_regs_status,
  input logic                                ghost_regs_ghost,
  input logic                                fifo_regs_valid,
  input logic           [       LEVEL_W-1:0] fifo_regs_level,
  input logic                                fifo_regs_overflow,
  input kp_config_t                          regs_seq_config,
  input logic                                regs_fifo_pop,
  input logic                                regs_fifo_flush,
  input logic                                irq_o,
  input logic           [     IRQ_COUNT-1:0] irq_enable_q,
  input logic           [               8:0] irq_level_q,
  input logic           [IRQ_FIFO_LEVEL-1:0] irq_sticky_q
);

  localparam int unsigned CONFIG_W = $bits(kp_config_t);
  localparam int unsigned TIMING_LSB = 3;
  localparam int unsigned TIMING_W = 2 * TIME_US_W;

  logic                      apb_setup;
  logic                      apb_access;
  logic [              31:0] offset;
  logic                      offset_unmapped;
  logic [     TIME_US_W-1:0] dwell_written;
  logic [     TIME_US_W-1:0] settle_written;
  logic                      timing_refused;
  logic                      past_run_q;
  logic                      write_access_prev;
  logic [IRQ_FIFO_LEVEL-1:0] sticky_events;
  logic [IRQ_FIFO_LEVEL-1:0] sticky_cleared;
  logic [     IRQ_COUNT-1:0] irq_status;

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign offset = 32'(paddr) & ~32'h3;
  assign offset_unmapped = !(offset inside {32'(REG_ID), 32'(REG_PARAM0), 32'(REG_PARAM1),
      32'(REG_CONFIG), 32'(REG_TIMING), 32'(REG_ACTIVE_CONFIG), 32'(REG_ACTIVE_TIMING),
      32'(REG_CMD), 32'(REG_STATUS), 32'(REG_IRQ_STATUS), 32'(REG_IRQ_ENABLE),
      32'(REG_IRQ_LEVEL), 32'(REG_DATA), 32'(REG_KEYS0), 32'(REG_KEYS1)});
  // TIMING as a write would leave it, judged in the setup phase.
  assign dwell_written = pstrb[0] ? pwdata[7:0] : regs_seq_config.dwell_us;
  assign settle_written = pstrb[1] ? pwdata[15:8] : regs_seq_config.settle_us;
  assign timing_refused = (settle_written == '0) || (settle_written >= dwell_written);
  assign irq_status = {(9'(fifo_regs_level) >= irq_level_q), irq_sticky_q};

  // Of the cycle before: an access phase writing, the sticky events, the
  // W1C clears.
  logic                      ghost_prev_q;
  logic                      ghost_prev2_q;
  logic                      wake_prev_q;
  logic                      overflow_prev_q;
  logic [IRQ_FIFO_LEVEL-1:0] clear_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q        <= 1'b0;
      write_access_prev <= 1'b0;
      ghost_prev_q      <= 1'b0;
      ghost_prev2_q     <= 1'b0;
      wake_prev_q       <= 1'b0;
      overflow_prev_q   <= 1'b0;
      clear_prev_q      <= '0;
    end else begin
      past_run_q <= 1'b1;
      write_access_prev <= apb_access && pwrite;
      ghost_prev_q <= ghost_regs_ghost;
      ghost_prev2_q <= ghost_prev_q;
      wake_prev_q <= seq_regs_status.wake;
      overflow_prev_q <= fifo_regs_overflow;
      clear_prev_q      <= (apb_access && pwrite && offset == 32'(REG_IRQ_STATUS) && pstrb[0]) ?
          pwdata[IRQ_FIFO_LEVEL-1:0] : '0;
    end
  end

  assign sticky_events  = {wake_prev_q, ghost_prev_q && !ghost_prev2_q, overflow_prev_q};
  assign sticky_cleared = clear_prev_q;

  a_pready_from_setup :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q |-> pready == $past(apb_setup))
  else $error("pready %0d, not the previous cycle's setup phase", pready);

  a_pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else $error("pslverr without pready");

  a_prdata_idle_zero :
  assert property (@(posedge pclk) disable iff (!presetn) !apb_access |-> prdata == '0)
  else $error("prdata 0x%08h outside an access phase", prdata);

  a_pslverr_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && apb_access |-> pslverr == (offset_unmapped ||
      (pwrite && offset == 32'(REG_TIMING) && $past(
    timing_refused
  ))))
  else $error("pslverr %0d at offset 0x%0h", pslverr, offset);

  a_timing_legal :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_seq_config.settle_us != '0 && regs_seq_config.settle_us < regs_seq_config.dwell_us)
  else
    $error(
      "TIMING holds SETTLE_US %0d, DWELL_US %0d",
      regs_seq_config.settle_us,
      regs_seq_config.dwell_us
    );

  a_clamps :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_seq_config.debounce != '0 && regs_seq_config.idle_scans != '0 && irq_level_q != '0 &&
      int'(irq_level_q) <= FIFO_DEPTH)
  else $error("a clamped field holds 0 or IRQ_LEVEL %0d", irq_level_q);

  a_pop_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q |-> regs_fifo_pop == (apb_access && !pwrite && offset == 32'(REG_DATA) &&
      $past(
    fifo_regs_valid
  )))
  else $error("FIFO pop strobe %0d outside a DATA read of a valid head", regs_fifo_pop);

  a_flush_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    regs_fifo_flush == (apb_access && pwrite && offset == 32'(REG_CMD) && pstrb[0] && pwdata[0]))
  else $error("FLUSH strobe %0d outside a CMD.FLUSH write", regs_fifo_flush);

  a_config_only_written :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && regs_seq_config[CONFIG_W-1:TIMING_LSB+TIMING_W] !=
      $past(
    regs_seq_config[CONFIG_W-1:TIMING_LSB+TIMING_W]
  ) || (past_run_q && regs_seq_config[TIMING_LSB-1:0] != $past(
    regs_seq_config[TIMING_LSB-1:0]
  )) |-> write_access_prev && $past(
    offset == 32'(REG_CONFIG)
  ))
  else $error("CONFIG changed without a CONFIG write access phase");

  a_timing_only_written :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && regs_seq_config[TIMING_LSB+:TIMING_W] != $past(
    regs_seq_config[TIMING_LSB+:TIMING_W]
  ) |-> write_access_prev && $past(
    offset == 32'(REG_TIMING)
  ) && !$past(
    timing_refused, 2
  ))
  else $error("TIMING changed without an accepted TIMING write access phase");

  a_timing_value :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q && write_access_prev && $past(
    offset == 32'(REG_TIMING)
  ) && !$past(
    timing_refused, 2
  ) |-> regs_seq_config.dwell_us == $past(
    dwell_written
  ) && regs_seq_config.settle_us == $past(
    settle_written
  ))
  else
    $error(
      "TIMING 0x%0h after a write, not the merged value", regs_seq_config[TIMING_LSB+:TIMING_W]
    );

  a_irq_enable_only_written :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q && irq_enable_q != $past(
    irq_enable_q
  ) |-> write_access_prev && $past(
    offset == 32'(REG_IRQ_ENABLE)
  ))
  else $error("IRQ_ENABLE changed without an IRQ_ENABLE write access phase");

  a_irq_level_only_written :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q && irq_level_q != $past(
    irq_level_q
  ) |-> write_access_prev && $past(
    offset == 32'(REG_IRQ_LEVEL)
  ))
  else $error("IRQ_LEVEL changed without an IRQ_LEVEL write access phase");

  a_sticky_set :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q |-> (sticky_events & ~irq_sticky_q) == '0)
  else $error("sticky IRQ bits 0x%0h not set after their event 0x%0h", irq_sticky_q, sticky_events);

  a_sticky_w1c :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q |-> ($past(
    irq_sticky_q
  ) & ~irq_sticky_q) == ($past(
    irq_sticky_q
  ) & sticky_cleared & ~sticky_events))
  else $error("sticky IRQ bits 0x%0h after 0x%0h: not the W1C", irq_sticky_q, $past(irq_sticky_q));

  a_sticky_rise :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q |-> (irq_sticky_q & ~$past(
    irq_sticky_q
  ) & ~sticky_events) == '0)
  else $error("sticky IRQ bits 0x%0h rose without their event", irq_sticky_q);

  a_irq_registered :
  assert property (@(posedge pclk) disable iff (!presetn) past_run_q |-> irq_o == $past(
    |(irq_status & irq_enable_q)
  ))
  else $error("irq_o %0d, not the OR of IRQ_STATUS and IRQ_ENABLE a cycle earlier", irq_o);

endmodule

bind keypad_scan_apb_regs keypad_scan_apb_regs_checker #(
  .APB_ADDR_WIDTH(APB_ADDR_WIDTH),
  .FIFO_DEPTH    (FIFO_DEPTH)
) u_checker (.*);
