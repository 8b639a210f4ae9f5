// Proof properties of keypad_scan_scan_seq (SymbiYosys, k-induction) over a
// count of the cycles each column has been driven: the drive of each state,
// dwell and sample exact, columns in order, scan ends, idle and wake as
// specified, a wake at column 0, ACTIVE copied only at a scan start.
module keypad_scan_scan_seq_formal
  import keypad_scan_pkg::*;
#(
  parameter  int unsigned CLK_MHZ     = 400,
  parameter  int unsigned ROWS        = 4,
  parameter  int unsigned COLS        = 4,
  parameter  int unsigned SYNC_STAGES = 2,
  localparam int unsigned PRESCALE_W  = $clog2(CLK_MHZ),
  localparam int unsigned DRIVE_W     = 20
) (
  input logic                            pclk,
  input logic                            presetn,
  input logic           [      ROWS-1:0] kp_row_i,
  input kp_config_t                      regs_seq_config,
  input logic                            debounce_seq_key_down,
  input logic           [      COLS-1:0] kp_col_oe_o,
  input kp_sample_t                      seq_ghost_sample,
  input kp_config_t                      seq_active_config,
  input kp_seq_status_t                  seq_regs_status,
  input seq_state_e                      rtl_state_q,
  input logic           [PRESCALE_W-1:0] rtl_prescale_q,
  input logic           [ TIME_US_W-1:0] rtl_dwell_left_q,
  input logic           [ TIME_US_W-1:0] rtl_settle_left_q,
  input logic                            rtl_sampled_q,
  input logic                            rtl_scan_pressed_q,
  input logic           [   COUNT_W-1:0] rtl_idle_count_q
);

  localparam logic [COL_W-1:0] LAST_COL = COL_W'(COLS - 1);

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  // The register file holds a legal TIMING (its proof).
  always_comb begin
    assume (regs_seq_config.settle_us != '0);
    assume (regs_seq_config.settle_us < regs_seq_config.dwell_us);
  end

  // ------------------------------------------------------ registered history
  logic                     scanning;
  logic                     idle;
  logic                     off;
  logic                     scanning_prev_q;
  logic                     idle_prev_q;
  logic                     off_prev_q;
  logic       [  COL_W-1:0] col_prev_q;
  logic       [   COLS-1:0] col_oe_prev_q;
  kp_config_t               config_prev_q;
  kp_config_t               active_prev_q;
  logic       [   ROWS-1:0] pins_q            [SYNC_STAGES+1];
  logic                     column_start;
  logic                     scan_start;
  logic       [DRIVE_W-1:0] drive_q;
  logic       [DRIVE_W-1:0] drive_now;
  logic       [DRIVE_W-1:0] dwell_cycles;
  logic       [DRIVE_W-1:0] settle_cycles;
  logic                     column_end_prev_q;
  logic                     scan_end_prev_q;
  logic                     scan_pressed_q;
  logic                     scan_pressed;
  logic       [  COUNT_W:0] empty_scans_q;
  logic                     idle_due_prev_q;
  logic                     past_run_q;

  // Pressed rows of the pins SYNC_STAGES + 1 cycles ago, inverted at their
  // own width.
  logic       [   ROWS-1:0] pins_pressed;
  assign pins_pressed = ~pins_q[SYNC_STAGES];
  assign scanning = seq_regs_status.scanning;
  assign idle = seq_regs_status.idle;
  assign off = !scanning && !idle;
  // A column start shows as a new column drive (COLS >= 2: every start
  // drives another column than the one before).
  assign column_start = scanning && (!scanning_prev_q || kp_col_oe_o != col_oe_prev_q);
  assign scan_start = column_start && (seq_regs_status.col == '0);
  // Cycles the current column has been driven, 1 in its first.
  assign drive_now = column_start ? DRIVE_W'(1) : drive_q;
  assign dwell_cycles = DRIVE_W'(seq_active_config.dwell_us) * DRIVE_W'(CLK_MHZ);
  assign settle_cycles = DRIVE_W'(seq_active_config.settle_us) * DRIVE_W'(CLK_MHZ);
  // Did any sample of this scan read a row pressed (the registered sample of
  // cycle n counts from n).
  assign scan_pressed = (!scan_start && scan_pressed_q) ||
      (seq_ghost_sample.valid && seq_ghost_sample.rows != '0);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q      <= 1'b0;
      scanning_prev_q <= 1'b0;
      idle_prev_q     <= 1'b0;
      off_prev_q      <= 1'b1;
      col_prev_q      <= '0;
      col_oe_prev_q   <= '0;
      config_prev_q   <= '0;
      active_prev_q   <= '0;
      for (int stage = 0; stage <= SYNC_STAGES; stage++) pins_q[stage] <= '1;
      drive_q           <= '0;
      column_end_prev_q <= 1'b0;
      scan_end_prev_q   <= 1'b0;
      scan_pressed_q    <= 1'b0;
      empty_scans_q     <= '0;
      idle_due_prev_q   <= 1'b0;
    end else begin
      past_run_q      <= 1'b1;
      scanning_prev_q <= scanning;
      idle_prev_q     <= idle;
      off_prev_q      <= off;
      col_prev_q      <= seq_regs_status.col;
      col_oe_prev_q   <= kp_col_oe_o;
      config_prev_q   <= regs_seq_config;
      active_prev_q   <= seq_active_config;
      pins_q[0]       <= kp_row_i;
      for (int stage = 1; stage <= SYNC_STAGES; stage++) pins_q[stage] <= pins_q[stage-1];
      column_end_prev_q <= scanning && (drive_now == dwell_cycles);
      scan_end_prev_q     <= scanning && (drive_now == dwell_cycles) &&
          (seq_regs_status.col == LAST_COL);
      scan_pressed_q <= scan_pressed;
      idle_due_prev_q     <= seq_active_config.idle_en && !scan_pressed &&
          !debounce_seq_key_down && (empty_scans_q + 1'b1 >= {1'b0, seq_active_config.idle_scans});
      // The empty-scan count: an empty scan with IDLE_EN adds one, any other
      // scan end clears it, and so does entering idle; a start from off or
      // idle begins at 0.
      if (scanning && (drive_now == dwell_cycles) && (seq_regs_status.col == LAST_COL)) begin
        if (seq_active_config.idle_en && !scan_pressed && !debounce_seq_key_down &&
            !(empty_scans_q + 1'b1 >= {1'b0, seq_active_config.idle_scans})) begin
          empty_scans_q <= empty_scans_q + 1'b1;
        end else begin
          empty_scans_q <= '0;
        end
      end else if (!scanning) begin
        empty_scans_q <= '0;
      end
      if (scanning) begin
        drive_q <= drive_now + 1'b1;
      end else begin
        drive_q <= '0;
      end
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    // In reset every column is released.
    if (!presetn) begin
      p_reset_released : assert (kp_col_oe_o == '0);
    end
  end

  always_comb begin
    if (presetn) begin
      p_state_legal : assert (rtl_state_q inside {SEQ_OFF, SEQ_SCAN, SEQ_IDLE});
      // The drive of each state.
      if (off) p_off_released : assert (kp_col_oe_o == '0);
      if (idle) p_idle_all : assert (kp_col_oe_o == '1);
      if (scanning) begin
        p_scan_one :
        assert (int'(seq_regs_status.col) < COLS &&
                             kp_col_oe_o == (COLS'(1) << seq_regs_status.col));
        // A dwell never runs past DWELL_US x CLK_MHZ cycles.
        p_dwell_bound : assert (drive_now <= dwell_cycles && drive_now != '0);
      end
      // One sample per column, in drive cycle SETTLE_US x CLK_MHZ + 1 (the
      // register after the tick), of the driven column.
      p_sample_time :
      assert (seq_ghost_sample.valid == (scanning && drive_now == settle_cycles + 1'b1));
      if (seq_ghost_sample.valid) begin
        p_sample_column : assert (seq_ghost_sample.col == seq_regs_status.col);
        // The pins of cycle ts - SYNC_STAGES, ts = n - 1.
        p_sample_rows : assert (seq_ghost_sample.rows == MAX_ROWS'(pins_pressed));
      end
      // ACTIVE_CONFIG.ENABLE: 1 while scanning or idle.
      p_active_enable : assert (seq_active_config.enable == !off);
      // Invariants that close the induction: the timers against the count.
      if (scanning) begin
        assert (int'(rtl_dwell_left_q) < int'(seq_active_config.dwell_us));
        assert (int'(rtl_prescale_q) < CLK_MHZ);
        assert (drive_now == DRIVE_W'(seq_active_config.dwell_us - 1'b1 - rtl_dwell_left_q) *
                DRIVE_W'(CLK_MHZ) + DRIVE_W'(CLK_MHZ - 1 - int'(rtl_prescale_q)) + 1'b1);
        assert (rtl_sampled_q == (drive_now > settle_cycles));
        if (rtl_sampled_q) begin
          assert (rtl_settle_left_q == '0);
        end else begin
          assert (rtl_settle_left_q + (seq_active_config.dwell_us - 1'b1 - rtl_dwell_left_q) ==
                  seq_active_config.settle_us - 1'b1);
        end
        assert (rtl_scan_pressed_q == scan_pressed);
        assert ({1'b0, rtl_idle_count_q} == empty_scans_q);
      end else begin
        assert (int'(rtl_prescale_q) == CLK_MHZ - 1);
      end
      assert (seq_active_config.settle_us != '0 &&
              seq_active_config.settle_us < seq_active_config.dwell_us);
    end
  end

  always_comb begin
    if (presetn && past_run_q) begin
      // A column ends exactly after DWELL_US x CLK_MHZ cycles: the next
      // column starts, or the scan stops, then and only then.
      if (scanning_prev_q) begin
        p_dwell_exact : assert ((column_start || !scanning) == column_end_prev_q);
      end
      // Columns in order; a scan starts at column 0 and stops only after
      // the last column.
      if (column_start) begin
        p_column_order :
        assert (seq_regs_status.col ==
                ((scanning_prev_q && col_prev_q != LAST_COL) ? col_prev_q + 1'b1 : '0));
      end
      if (scanning_prev_q && !scanning) begin
        p_stop_after_last : assert (scan_end_prev_q);
      end
      // At a scan end: off if ENABLE reads 0, idle if due, else a new scan.
      if (scan_end_prev_q) begin
        p_scan_end : assert (!config_prev_q.enable ? off : (idle_due_prev_q ? idle : scan_start));
      end
      // Off: a scan starts in the first cycle ENABLE reads 1.
      if (off_prev_q) begin
        p_start_from_off : assert (config_prev_q.enable ? scan_start : off);
      end
      // Idle: off when ENABLE reads 0, else a wake at column 0 when any
      // synchronized row reads 0 (its pin SYNC_STAGES cycles before).
      if (idle_prev_q) begin
        p_idle_exit :
        assert (!config_prev_q.enable ? off :
                ((pins_q[SYNC_STAGES] != '1) ? (scan_start && kp_col_oe_o == COLS'(1)) : idle));
      end
      p_wake_strobe : assert (seq_regs_status.wake == (idle_prev_q && scanning));
      // Settings: ACTIVE changes only at a scan start, and takes the
      // software copy read in its decision cycle.
      if (scan_start) begin
        p_active_at_start :
        assert (seq_active_config == {config_prev_q[$bits(kp_config_t)-1:1], 1'b1});
      end else begin
        p_active_holds :
        assert (seq_active_config[$bits(kp_config_t)-1:1] == active_prev_q[$bits(kp_config_t)-1:1]);
      end
    end
  end

endmodule

bind keypad_scan_scan_seq keypad_scan_scan_seq_formal #(
  .CLK_MHZ    (CLK_MHZ),
  .ROWS       (ROWS),
  .COLS       (COLS),
  .SYNC_STAGES(SYNC_STAGES)
) u_scan_seq_formal (
  .pclk                 (pclk),
  .presetn              (presetn),
  .kp_row_i             (kp_row_i),
  .regs_seq_config      (regs_seq_config),
  .debounce_seq_key_down(debounce_seq_key_down),
  .kp_col_oe_o          (kp_col_oe_o),
  .seq_ghost_sample     (seq_ghost_sample),
  .seq_active_config    (seq_active_config),
  .seq_regs_status      (seq_regs_status),
  .rtl_state_q          (state_q),
  .rtl_prescale_q       (prescale_q),
  .rtl_dwell_left_q     (dwell_left_q),
  .rtl_settle_left_q    (settle_left_q),
  .rtl_sampled_q        (sampled_q),
  .rtl_scan_pressed_q   (scan_pressed_q),
  .rtl_idle_count_q     (idle_count_q)
);
