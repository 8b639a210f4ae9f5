// Cover points of keypad_scan_scan_seq for the coverage target: dwell, settle
// and scan period measured exact, column order and wrap, ENABLE set and cleared,
// settings written mid-scan and copied at a scan start, idle at IDLE_SCANS 1, 2
// and 255, the idle count cleared, a wake on every row and in idle's first cycle.
module keypad_scan_scan_seq_cover
  import keypad_scan_pkg::*;
#(
  parameter int unsigned CLK_MHZ = 400,
  parameter int unsigned COLS    = 4
) (
  input logic                      pclk,
  input logic                      presetn,
  input seq_state_e                state_q,
  input kp_config_t                regs_seq_config,
  input kp_config_t                active_q,
  input logic                      column_start,
  input logic                      column_end,
  input logic                      scan_end,
  input logic                      scan_start,
  input logic                      sample_now,
  input logic                      go_off,
  input logic                      go_idle,
  input logic                      wake,
  input logic       [ COUNT_W-1:0] idle_count_q,
  input logic                      scan_pressed_q,
  input logic                      debounce_seq_key_down,
  input logic       [MAX_ROWS-1:0] rows_pressed
);

  localparam int unsigned SETTINGS_W = $bits(kp_config_t) - 1;

  // Cycles since the current column's and scan's start decision, and the
  // column's sample point, counted here from the decisions alone.
  int unsigned column_cycles_q;
  int unsigned sample_at_q;
  int unsigned scan_cycles_q;
  logic        go_idle_q;
  logic        column_exact;
  logic        settings_changed;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      column_cycles_q <= 0;
      sample_at_q     <= 0;
      scan_cycles_q   <= 0;
      go_idle_q       <= 1'b0;
    end else begin
      column_cycles_q <= column_start ? 1 : column_cycles_q + 1;
      scan_cycles_q   <= scan_start ? 1 : scan_cycles_q + 1;
      if (column_start) sample_at_q <= 0;
      else if (sample_now) sample_at_q <= column_cycles_q;
      go_idle_q <= go_idle;
    end
  end

  // A column that ends D x C cycles after its start, sampled S x C cycles in.
  assign column_exact = column_end && (column_cycles_q == active_q.dwell_us * CLK_MHZ)
                        && (sample_at_q == active_q.settle_us * CLK_MHZ);
  assign settings_changed = regs_seq_config[SETTINGS_W:1] != active_q[SETTINGS_W:1];

  c_seq_timing_d2_s1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    column_exact && active_q.dwell_us == 8'd2 && active_q.settle_us == 8'd1);
  c_seq_timing_d255_s254 :
  cover property (@(posedge pclk) disable iff (!presetn)
    column_exact && active_q.dwell_us == 8'd255 && active_q.settle_us == 8'd254);
  c_seq_timing_defaults :
  cover property (@(posedge pclk) disable iff (!presetn)
    column_exact && active_q.dwell_us == 8'(DWELL_US_RESET)
    && active_q.settle_us == 8'(SETTLE_US_RESET));

  c_seq_column_next :
  cover property (@(posedge pclk) disable iff (!presetn) column_end && !scan_end);
  c_seq_column_wrap :
  cover property (@(posedge pclk) disable iff (!presetn) scan_end && scan_start);
  c_seq_scan_period :
  cover property (@(posedge pclk) disable iff (!presetn)
    scan_end && scan_cycles_q == COLS * active_q.dwell_us * CLK_MHZ);

  c_seq_enable_while_off :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == SEQ_OFF && regs_seq_config.enable);
  c_seq_enable_cleared_mid_scan :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == SEQ_SCAN && !regs_seq_config.enable && !scan_end);
  c_seq_off_at_scan_end :
  cover property (@(posedge pclk) disable iff (!presetn) go_off && state_q == SEQ_SCAN);
  c_seq_enable_cleared_in_idle :
  cover property (@(posedge pclk) disable iff (!presetn) go_off && state_q == SEQ_IDLE);

  c_seq_settings_written_mid_scan :
  cover property (@(posedge pclk) disable iff (!presetn)
    state_q == SEQ_SCAN && !scan_start && settings_changed);
  c_seq_active_copy_at_start :
  cover property (@(posedge pclk) disable iff (!presetn)
    scan_start && state_q == SEQ_SCAN && settings_changed);

  c_seq_idle_after_1 :
  cover property (@(posedge pclk) disable iff (!presetn) go_idle && active_q.idle_scans == 8'd1);
  c_seq_idle_after_2 :
  cover property (@(posedge pclk) disable iff (!presetn) go_idle && active_q.idle_scans == 8'd2);
  c_seq_idle_after_255 :
  cover property (@(posedge pclk) disable iff (!presetn) go_idle && active_q.idle_scans == 8'd255);
  c_seq_idle_count_cleared_by_row :
  cover property (@(posedge pclk) disable iff (!presetn)
    scan_end && active_q.idle_en && idle_count_q != '0 && scan_pressed_q);
  c_seq_idle_count_cleared_by_key_down :
  cover property (@(posedge pclk) disable iff (!presetn)
    scan_end && active_q.idle_en && idle_count_q != '0 && !scan_pressed_q
    && debounce_seq_key_down);

  c_seq_wake_row_0 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[0]);
  c_seq_wake_row_1 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[1]);
  c_seq_wake_row_2 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[2]);
  c_seq_wake_row_3 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[3]);
  c_seq_wake_row_4 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[4]);
  c_seq_wake_row_5 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[5]);
  c_seq_wake_row_6 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[6]);
  c_seq_wake_row_7 :
  cover property (@(posedge pclk) disable iff (!presetn) wake && rows_pressed[7]);
  c_seq_wake_first_idle_cycle :
  cover property (@(posedge pclk) disable iff (!presetn) wake && go_idle_q);

endmodule

bind keypad_scan_scan_seq keypad_scan_scan_seq_cover #(
  .CLK_MHZ(CLK_MHZ),
  .COLS   (COLS)
) u_scan_seq_cover (
  .pclk                 (pclk),
  .presetn              (presetn),
  .state_q              (state_q),
  .regs_seq_config      (regs_seq_config),
  .active_q             (active_q),
  .column_start         (column_start),
  .column_end           (column_end),
  .scan_end             (scan_end),
  .scan_start           (scan_start),
  .sample_now           (sample_now),
  .go_off               (go_off),
  .go_idle              (go_idle),
  .wake                 (wake),
  .idle_count_q         (idle_count_q),
  .scan_pressed_q       (scan_pressed_q),
  .debounce_seq_key_down(debounce_seq_key_down),
  .rows_pressed         (rows_pressed)
);
