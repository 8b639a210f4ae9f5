// Proof properties of keypad_scan_apb_regs (SymbiYosys, k-induction) against
// any APB4 requester: zero-wait-state responses, PSLVERR exactly for an
// unmapped offset or a refused TIMING write, no register or strobe changing
// outside the access phase that writes it, TIMING always 1 <= SETTLE_US <
// DWELL_US, the clamps, and W1C sticky interrupt bits set after their event.
module keypad_scan_apb_regs_formal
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
  input logic           [               2:0] pprot,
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

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  logic        apb_setup;
  logic        apb_access;
  logic [31:0] offset;
  logic        offset_unmapped;
  logic [31:0] strobe_mask;
  logic [ 7:0] dwell_written;
  logic [ 7:0] settle_written;
  logic        timing_refused;

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign offset = 32'(paddr) & ~32'h3;
  assign offset_unmapped = !(offset inside {32'(REG_ID), 32'(REG_PARAM0), 32'(REG_PARAM1),
      32'(REG_CONFIG), 32'(REG_TIMING), 32'(REG_ACTIVE_CONFIG), 32'(REG_ACTIVE_TIMING),
      32'(REG_CMD), 32'(REG_STATUS), 32'(REG_IRQ_STATUS), 32'(REG_IRQ_ENABLE),
      32'(REG_IRQ_LEVEL), 32'(REG_DATA), 32'(REG_KEYS0), 32'(REG_KEYS1)});
  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  // TIMING as a write would leave it: byte 0 DWELL_US, byte 1 SETTLE_US.
  assign dwell_written = pstrb[0] ? pwdata[7:0] : regs_seq_config.dwell_us;
  assign settle_written = pstrb[1] ? pwdata[15:8] : regs_seq_config.settle_us;
  assign timing_refused = (settle_written == '0) || (settle_written >= dwell_written);

  // ------------------------------------------------------ registered history
  logic                            past_run_q;
  logic                            setup_prev_q;
  logic                            access_prev_q;
  logic                            write_prev_q;
  logic       [              31:0] offset_prev_q;
  logic       [              31:0] wdata_prev_q;
  logic       [               3:0] strb_prev_q;
  logic       [APB_ADDR_WIDTH-1:0] addr_prev_q;
  logic       [               2:0] prot_prev_q;
  logic                            valid_prev_q;
  logic                            refused_prev_q;
  logic                            ghost_prev_q;
  logic                            ghost_prev2_q;
  logic                            overflow_prev_q;
  logic                            wake_prev_q;
  logic                            irq_expected_q;
  kp_config_t                      config_prev_q;
  logic       [     IRQ_COUNT-1:0] irq_enable_prev_q;
  logic       [               8:0] irq_level_prev_q;
  logic       [IRQ_FIFO_LEVEL-1:0] irq_sticky_prev_q;
  logic       [     IRQ_COUNT-1:0] irq_status_now;

  assign irq_status_now = {(9'(fifo_regs_level) >= irq_level_q), irq_sticky_q};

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
      prot_prev_q       <= '0;
      valid_prev_q      <= 1'b0;
      refused_prev_q    <= 1'b0;
      ghost_prev_q      <= 1'b0;
      ghost_prev2_q     <= 1'b0;
      overflow_prev_q   <= 1'b0;
      wake_prev_q       <= 1'b0;
      irq_expected_q    <= 1'b0;
      config_prev_q     <= '0;
      irq_enable_prev_q <= '0;
      irq_level_prev_q  <= '0;
      irq_sticky_prev_q <= '0;
    end else begin
      past_run_q        <= 1'b1;
      setup_prev_q      <= apb_setup;
      access_prev_q     <= apb_access;
      write_prev_q      <= pwrite;
      offset_prev_q     <= offset;
      wdata_prev_q      <= pwdata;
      strb_prev_q       <= pstrb;
      addr_prev_q       <= paddr;
      prot_prev_q       <= pprot;
      valid_prev_q      <= fifo_regs_valid;
      // The TIMING refusal is judged in the setup phase.
      refused_prev_q    <= timing_refused;
      ghost_prev_q      <= ghost_regs_ghost;
      ghost_prev2_q     <= ghost_prev_q;
      overflow_prev_q   <= fifo_regs_overflow;
      wake_prev_q       <= seq_regs_status.wake;
      irq_expected_q    <= |(irq_status_now & irq_enable_q);
      config_prev_q     <= regs_seq_config;
      irq_enable_prev_q <= irq_enable_q;
      irq_level_prev_q  <= irq_level_q;
      irq_sticky_prev_q <= irq_sticky_q;
    end
  end

  // -------------------------------------------------------- the requester
  // APB4: penable only with psel; a setup phase is followed by the access
  // phase with the same controls; an access phase comes only after a setup
  // phase (this completer never waits).
  logic controls_held;
  assign controls_held = (pwrite == write_prev_q) && (paddr == addr_prev_q) &&
      (pwdata == wdata_prev_q) && (pstrb == strb_prev_q) && (pprot == prot_prev_q);

  always_comb begin
    if (penable) assume (psel);
    if (apb_access) assume (past_run_q && setup_prev_q);
    if (past_run_q && setup_prev_q) assume (apb_access && controls_held);
  end

  // ------------------------------------------------------------- properties
  logic                      write_access;
  logic                      timing_write;
  logic                      sticky_cleared;
  logic [IRQ_FIFO_LEVEL-1:0] sticky_events;

  assign write_access   = access_prev_q && write_prev_q;
  assign timing_write   = write_access && (offset_prev_q == 32'(REG_TIMING)) && !refused_prev_q;
  assign sticky_events  = {wake_prev_q, ghost_prev_q && !ghost_prev2_q, overflow_prev_q};
  assign sticky_cleared = write_access && (offset_prev_q == 32'(REG_IRQ_STATUS)) && strb_prev_q[0];

  always_comb begin
    if (presetn) begin
      // Zero wait states: pready in every access phase and only there;
      // pslverr only with it; read data 0 outside access phases.
      p_pready_registered : assert (pready == (past_run_q && setup_prev_q));
      p_pslverr_with_pready : assert (!pslverr || pready);
      p_prdata_idle_zero : assert (apb_access || prdata == '0);
      // The register always holds a legal TIMING, so every scan has a sample
      // inside its dwell; the clamps of CONFIG and IRQ_LEVEL.
      p_timing_legal :
      assert (regs_seq_config.settle_us != '0 &&
              regs_seq_config.settle_us < regs_seq_config.dwell_us);
      p_config_clamps : assert (regs_seq_config.debounce != '0 && regs_seq_config.idle_scans != '0);
      p_irq_level_clamp : assert (irq_level_q != '0 && int'(irq_level_q) <= FIFO_DEPTH);
      // DATA pop and FLUSH strobes exactly in the access phase of their own
      // access: a pop only of a valid head.
      p_pop :
      assert (regs_fifo_pop == (apb_access && !pwrite && (offset == 32'(REG_DATA)) &&
                                valid_prev_q));
      p_flush :
      assert (regs_fifo_flush == (apb_access && pwrite && (offset == 32'(REG_CMD)) &&
                                  pstrb[0] && pwdata[0]));
    end
  end

  always_comb begin
    if (presetn && past_run_q) begin
      p_pslverr :
      assert (pslverr == (apb_access && (offset_unmapped ||
                          (pwrite && (offset == 32'(REG_TIMING)) && refused_prev_q))));
      // Registers change only at the end of an access phase writing them; a
      // refused TIMING write or a write to any other offset changes nothing.
      if ({regs_seq_config.idle_scans, regs_seq_config.debounce, regs_seq_config.idle_en,
           regs_seq_config.ghost_en, regs_seq_config.enable} !=
          {config_prev_q.idle_scans, config_prev_q.debounce, config_prev_q.idle_en,
           config_prev_q.ghost_en, config_prev_q.enable}) begin
        p_config_write : assert (write_access && (offset_prev_q == 32'(REG_CONFIG)));
      end
      if ({regs_seq_config.settle_us, regs_seq_config.dwell_us} !=
          {config_prev_q.settle_us, config_prev_q.dwell_us}) begin
        p_timing_write : assert (timing_write);
      end
      if (timing_write) begin
        p_timing_value :
        assert (regs_seq_config.dwell_us == (strb_prev_q[0] ? wdata_prev_q[7:0] :
                                             config_prev_q.dwell_us) &&
                regs_seq_config.settle_us == (strb_prev_q[1] ? wdata_prev_q[15:8] :
                                              config_prev_q.settle_us));
      end
      if (irq_enable_q != irq_enable_prev_q) begin
        p_irq_enable_write : assert (write_access && (offset_prev_q == 32'(REG_IRQ_ENABLE)));
      end
      if (irq_level_q != irq_level_prev_q) begin
        p_irq_level_write : assert (write_access && (offset_prev_q == 32'(REG_IRQ_LEVEL)));
      end
      // W1C: a sticky bit is set in the cycle after its event strobe, and
      // clears only by a write of 1 to it with pstrb[0], unless its event
      // comes in the same cycle.
      p_sticky_set : assert ((sticky_events & ~irq_sticky_q) == '0);
      p_sticky_clear :
      assert ((irq_sticky_prev_q & ~irq_sticky_q) ==
              (sticky_cleared ? (irq_sticky_prev_q & wdata_prev_q[IRQ_FIFO_LEVEL-1:0] &
                                 ~sticky_events) : '0));
      p_sticky_rise : assert ((irq_sticky_q & ~irq_sticky_prev_q & ~sticky_events) == '0);
      // irq_o: the OR of IRQ_STATUS AND IRQ_ENABLE, one cycle later.
      p_irq_registered : assert (irq_o == irq_expected_q);
    end
  end

endmodule

bind keypad_scan_apb_regs keypad_scan_apb_regs_formal #(
  .APB_ADDR_WIDTH(APB_ADDR_WIDTH),
  .FIFO_DEPTH    (FIFO_DEPTH)
) u_apb_regs_formal (.*);
