// Bound checker of keypad_scan_scan_seq: legal states, the column drive of
// each state (one column while scanning, every column in idle, none when
// off), column changes only on a tick, samples at least 2 x CLK_MHZ apart
// and on the driven column, a wake only from idle; and the properties of the
// formal proof (the specification's Formal proofs) at the end.
module keypad_scan_scan_seq_checker
  import keypad_scan_pkg::*;
#(
  parameter int unsigned CLK_MHZ     = 400,
  parameter int unsigned ROWS        = 4,
  parameter int unsigned COLS        = 4,
  parameter int unsigned SYNC_STAGES = 2
) (
  input logic                      pclk,
  input logic                      presetn,
  input seq_state_e                state_q,
  input logic                      tick,
  input logic           [ROWS-1:0] kp_row_i,
  input kp_config_t                regs_seq_config,
  input logic                      debounce_seq_key_down,
  input logic           [COLS-1:0] kp_col_oe_o,
  input kp_sample_t                seq_ghost_sample,
  input kp_config_t                seq_active_config,
  input kp_seq_status_t            seq_regs_status
);

  localparam int unsigned SAMPLE_GAP_MIN = 2 * CLK_MHZ;

  // Cycles since the last sample strobe, saturating.
  logic [31:0] since_sample_q;
  logic        sampled_once_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      since_sample_q <= '0;
      sampled_once_q <= 1'b0;
    end else if (seq_ghost_sample.valid) begin
      since_sample_q <= 32'd1;
      sampled_once_q <= 1'b1;
    end else if (since_sample_q != '1) begin
      since_sample_q <= since_sample_q + 32'd1;
    end
  end

  a_state_legal :
  assert property (@(posedge pclk) disable iff (!presetn) state_q inside {SEQ_OFF, SEQ_SCAN, SEQ_IDLE})
  else $error("sequencer state %0d is not a legal state", state_q);

  a_status_is_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_regs_status.scanning == (state_q == SEQ_SCAN) && seq_regs_status.idle == (state_q == SEQ_IDLE))
  else $error("sequencer status does not show its state");

  a_one_column_scanning :
  assert property (@(posedge pclk) disable iff (!presetn) seq_regs_status.scanning |-> $onehot(
    kp_col_oe_o
  ))
  else $error("kp_col_oe_o 0x%0h while scanning: not exactly one column", kp_col_oe_o);

  a_every_column_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_regs_status.idle |-> kp_col_oe_o == '1)
  else $error("kp_col_oe_o 0x%0h in idle: not every column", kp_col_oe_o);

  a_no_column_off :
  assert property (@(posedge pclk) disable iff (!presetn)
    !seq_regs_status.scanning && !seq_regs_status.idle |-> kp_col_oe_o == '0)
  else $error("kp_col_oe_o 0x%0h while off", kp_col_oe_o);

  a_status_column_driven :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_regs_status.scanning |-> kp_col_oe_o[seq_regs_status.col])
  else $error("STATUS column %0d is not the driven column", seq_regs_status.col);

  // While scanning, the drive moves only at the tick that ends a column.
  a_column_moves_on_tick :
  assert property (@(posedge pclk) disable iff (!presetn) seq_regs_status.scanning && $past(
    seq_regs_status.scanning
  ) && kp_col_oe_o != $past(
    kp_col_oe_o
  ) |-> $past(
    tick
  ))
  else $error("the driven column changed without a tick");

  a_sample_gap :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid && sampled_once_q |-> since_sample_q >= SAMPLE_GAP_MIN)
  else $error("samples %0d cycles apart, less than 2 x CLK_MHZ", since_sample_q);

  a_sample_on_driven_column :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid |-> seq_regs_status.scanning && kp_col_oe_o[seq_ghost_sample.col])
  else $error("sample of column %0d while it is not driven", seq_ghost_sample.col);

  a_sample_rows_in_matrix :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid |-> (seq_ghost_sample.rows >> ROWS) == '0)
  else $error("sample rows 0x%0h beyond ROWS", seq_ghost_sample.rows);

  a_wake_from_idle :
  assert property (@(posedge pclk) disable iff (!presetn) seq_regs_status.wake |-> $past(
    seq_regs_status.idle
  ) && seq_regs_status.scanning)
  else $error("wake strobe not at a step from idle to scanning");

  // ----------------------------------------------- counterparts of the proof
  // A count of the cycles the current column has been driven (1 in its
  // first), the column drive of reset, every dwell and sample exact, the
  // order of columns, scan ends, starts, idle and wake, and ACTIVE copied
  // only at a scan start. A column start is a new drive, or the end of the
  // count (COLS = 1 drives the same column again).
  localparam int unsigned DRIVE_W = 20;
  localparam logic [COL_W-1:0] LAST_COL = COL_W'(COLS - 1);
  localparam int unsigned CONFIG_W = $bits(kp_config_t);

  logic                     scanning;
  logic                     off;
  logic                     past_run_q;
  logic                     scanning_prev_q;
  logic                     idle_prev_q;
  logic                     off_prev_q;
  logic       [  COL_W-1:0] col_prev_q;
  logic       [   COLS-1:0] col_oe_prev_q;
  kp_config_t               config_prev_q;
  kp_config_t               active_prev_q;
  logic       [   ROWS-1:0] pins_q            [SYNC_STAGES+1];
  logic       [   ROWS-1:0] pins_pressed;
  logic                     drive_changed;
  logic                     column_start;
  logic                     scan_start;
  logic       [DRIVE_W-1:0] drive_q;
  logic       [DRIVE_W-1:0] drive_now;
  logic       [DRIVE_W-1:0] dwell_cycles;
  logic       [DRIVE_W-1:0] settle_cycles;
  logic                     column_end;
  logic                     column_end_prev_q;
  logic                     scan_end_prev_q;
  logic                     scan_pressed_q;
  logic                     scan_pressed;
  logic       [  COUNT_W:0] empty_scans_q;
  logic                     idle_due;
  logic                     idle_due_prev_q;

  assign scanning = seq_regs_status.scanning;
  assign off = !seq_regs_status.scanning && !seq_regs_status.idle;
  assign drive_changed = scanning_prev_q && (kp_col_oe_o != col_oe_prev_q);
  assign column_start = scanning && (!scanning_prev_q || drive_changed || column_end_prev_q);
  assign scan_start = column_start && (seq_regs_status.col == '0);
  assign drive_now = column_start ? DRIVE_W'(1) : drive_q;
  assign dwell_cycles = DRIVE_W'(seq_active_config.dwell_us) * DRIVE_W'(CLK_MHZ);
  assign settle_cycles = DRIVE_W'(seq_active_config.settle_us) * DRIVE_W'(CLK_MHZ);
  assign column_end = scanning && (drive_now == dwell_cycles);
  assign pins_pressed = ~pins_q[SYNC_STAGES];
  assign scan_pressed = (!scan_start && scan_pressed_q) ||
      (seq_ghost_sample.valid && seq_ghost_sample.rows != '0);
  assign idle_due = seq_active_config.idle_en && !scan_pressed && !debounce_seq_key_down &&
      (empty_scans_q + 1'b1 >= {1'b0, seq_active_config.idle_scans});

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
      idle_prev_q     <= seq_regs_status.idle;
      off_prev_q      <= off;
      col_prev_q      <= seq_regs_status.col;
      col_oe_prev_q   <= kp_col_oe_o;
      config_prev_q   <= regs_seq_config;
      active_prev_q   <= seq_active_config;
      pins_q[0]       <= kp_row_i;
      for (int stage = 1; stage <= SYNC_STAGES; stage++) pins_q[stage] <= pins_q[stage-1];
      drive_q           <= scanning ? drive_now + 1'b1 : '0;
      column_end_prev_q <= column_end;
      scan_end_prev_q   <= column_end && (seq_regs_status.col == LAST_COL);
      scan_pressed_q    <= scan_pressed;
      idle_due_prev_q   <= idle_due;
      // Empty scans with IDLE_EN add one, any other scan end or idle entry
      // clears the count, a start from off or idle begins at 0.
      if (column_end && (seq_regs_status.col == LAST_COL)) begin
        empty_scans_q <= (idle_due || !seq_active_config.idle_en || scan_pressed ||
                          debounce_seq_key_down) ? '0 : empty_scans_q + 1'b1;
      end else if (!scanning) begin
        empty_scans_q <= '0;
      end
    end
  end

  // From the second edge in reset: a simulation that starts in reset gives
  // the flops no reset edge before the first clock edge.
  logic in_reset_q = 1'b0;
  always_ff @(posedge pclk) in_reset_q <= !presetn;

  a_reset_released :
  assert property (@(posedge pclk) !presetn && in_reset_q |-> kp_col_oe_o == '0)
  else $error("kp_col_oe_o 0x%0h in reset", kp_col_oe_o);

  a_scan_drive_is_column :
  assert property (@(posedge pclk) disable iff (!presetn)
    scanning |-> 32'(seq_regs_status.col) < COLS && kp_col_oe_o == (COLS'(1) << seq_regs_status.col))
  else $error("kp_col_oe_o 0x%0h is not column %0d", kp_col_oe_o, seq_regs_status.col);

  a_dwell_bound :
  assert property (@(posedge pclk) disable iff (!presetn) scanning |-> drive_now <= dwell_cycles)
  else $error("column driven %0d cycles, past DWELL_US x CLK_MHZ", drive_now);

  a_dwell_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && (drive_changed || (scanning_prev_q && !scanning)) |-> column_end_prev_q)
  else $error("column ended after %0d cycles, not DWELL_US x CLK_MHZ", drive_q - 1);

  if (COLS > 1) begin : g_dwell_ends
    a_dwell_ends :
    assert property (@(posedge pclk) disable iff (!presetn)
      past_run_q && column_end_prev_q |-> drive_changed || !scanning)
    else $error("column still driven after DWELL_US x CLK_MHZ cycles");
  end

  a_sample_time :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid == (scanning && drive_now == settle_cycles + 1'b1))
  else
    $error(
      "sample strobe %0d in drive cycle %0d, SETTLE_US x CLK_MHZ is %0d",
      seq_ghost_sample.valid,
      drive_now,
      settle_cycles
    );

  a_sample_column_rows :
  assert property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid |-> seq_ghost_sample.col == seq_regs_status.col &&
      seq_ghost_sample.rows == MAX_ROWS'(pins_pressed))
  else
    $error(
      "sample rows 0x%0h, the pins SYNC_STAGES earlier give 0x%0h",
      seq_ghost_sample.rows,
      pins_pressed
    );

  a_column_order :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && column_start |-> seq_regs_status.col ==
      ((scanning_prev_q && col_prev_q != LAST_COL) ? col_prev_q + 1'b1 : '0))
  else $error("column %0d after column %0d", seq_regs_status.col, col_prev_q);

  a_stop_after_last :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && scanning_prev_q && !scanning |-> scan_end_prev_q)
  else $error("scanning stopped before the end of the last column");

  a_scan_end :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && scan_end_prev_q |->
      (!config_prev_q.enable ? off : (idle_due_prev_q ? seq_regs_status.idle : scan_start)))
  else $error("scan end: not off, idle or a new scan as ENABLE and the idle count order");

  a_start_from_off :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && off_prev_q |-> (config_prev_q.enable ? scan_start : off))
  else $error("off: ENABLE %0d but scanning %0d", config_prev_q.enable, scanning);

  a_idle_exit :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && idle_prev_q |-> (!config_prev_q.enable ? off :
      ((pins_q[SYNC_STAGES] != '1) ? scan_start && kp_col_oe_o == COLS'(1) : seq_regs_status.idle)))
  else
    $error("idle: not off, a wake at column 0 on a low row, or idle as the rows and ENABLE order");

  a_wake_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q |-> seq_regs_status.wake == (idle_prev_q && scanning))
  else
    $error(
      "wake strobe %0d, a step from idle to scanning %0d",
      seq_regs_status.wake,
      idle_prev_q && scanning
    );

  a_active_enable :
  assert property (@(posedge pclk) disable iff (!presetn) seq_active_config.enable == !off)
  else $error("ACTIVE_CONFIG.ENABLE %0d while off %0d", seq_active_config.enable, off);

  a_active_at_start :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && scan_start |-> seq_active_config == {config_prev_q[CONFIG_W-1:1], 1'b1})
  else $error("ACTIVE is not the settings read at the scan start");

  a_active_holds :
  assert property (@(posedge pclk) disable iff (!presetn)
    past_run_q && !scan_start |-> seq_active_config[CONFIG_W-1:1] == active_prev_q[CONFIG_W-1:1])
  else $error("ACTIVE changed outside a scan start");

endmodule

bind keypad_scan_scan_seq keypad_scan_scan_seq_checker #(
  .CLK_MHZ    (CLK_MHZ),
  .ROWS       (ROWS),
  .COLS       (COLS),
  .SYNC_STAGES(SYNC_STAGES)
) u_checker (.*);
