// Bound checker of keypad_scan_debounce: the state moves only after a sample,
// never for a guarded key; every event names a changed, unreported key with
// its new state, every change is reported within ROWS + 2 cycles, KEY_DOWN
// follows the state; and the properties of the formal proof at the end.
module keypad_scan_debounce_checker
  import keypad_scan_pkg::*;
#(
  parameter int unsigned ROWS = 4,
  parameter int unsigned COLS = 4
) (
  input logic                            pclk,
  input logic                            presetn,
  input kp_guarded_t                     ghost_debounce_sample,
  input logic             [ COUNT_W-1:0] regs_debounce_count,
  input kp_event_strobe_t                debounce_fifo_event,
  input logic             [MAX_KEYS-1:0] debounce_regs_keys,
  input logic                            debounce_seq_key_down
);

  localparam int unsigned REPORT_CYCLES = ROWS + 2;

  // Keys whose debounced state changed and whose event has not come yet,
  // and how long the oldest has waited.
  logic        [MAX_KEYS-1:0] owed_q;
  logic        [         7:0] owed_age_q;
  logic        [MAX_KEYS-1:0] changed;
  logic        [MAX_KEYS-1:0] event_key;
  logic        [MAX_KEYS-1:0] prev_keys_q;
  logic                       prev_valid_q;
  int unsigned                event_index;

  assign event_index = 32'(debounce_fifo_event.word.col) * MAX_ROWS + 32'(debounce_fifo_event.word.row);
  assign changed = prev_valid_q ? (debounce_regs_keys ^ prev_keys_q) : '0;
  assign event_key = debounce_fifo_event.valid ? (MAX_KEYS'(1) << event_index) : '0;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      owed_q       <= '0;
      owed_age_q   <= '0;
      prev_keys_q  <= '0;
      prev_valid_q <= 1'b0;
    end else begin
      owed_q <= (owed_q | changed) & ~event_key;
      owed_age_q   <= (((owed_q | changed) & ~event_key) == '0) ? 8'd0 :
          (owed_age_q == 8'hFF ? owed_age_q : owed_age_q + 8'd1);
      prev_keys_q <= debounce_regs_keys;
      prev_valid_q <= 1'b1;
    end
  end

  a_keys_move_after_sample :
  assert property (@(posedge pclk) disable iff (!presetn) changed != '0 |-> $past(
    ghost_debounce_sample.valid
  ))
  else $error("debounced state changed without a sample the cycle before");

  a_keys_only_sampled_column :
  assert property (@(posedge pclk) disable iff (!presetn)
    changed != '0 |-> (changed & ~(MAX_KEYS'({MAX_ROWS{1'b1}}) << ($past(
    ghost_debounce_sample.col
  ) * MAX_ROWS))) == '0)
  else $error("debounced state changed outside the sampled column");

  for (genvar row = 0; row < MAX_ROWS; row++) begin : g_guard
    a_guarded_key_holds :
    assert property (@(posedge pclk) disable iff (!presetn)
      ghost_debounce_sample.valid && ghost_debounce_sample.guard[row] |=>
        !changed[$past(
      ghost_debounce_sample.col
    )*MAX_ROWS+row])
    else $error("guarded key (%0d, %0d) changed state", row, $past(ghost_debounce_sample.col));
  end

  a_event_for_a_change :
  assert property (@(posedge pclk) disable iff (!presetn)
    debounce_fifo_event.valid |-> (owed_q & event_key) != '0)
  else
    $error(
      "event for key (%0d, %0d) without a debounced change",
      debounce_fifo_event.word.row,
      debounce_fifo_event.word.col
    );

  a_event_direction :
  assert property (@(posedge pclk) disable iff (!presetn)
    debounce_fifo_event.valid |-> debounce_fifo_event.word.press == debounce_regs_keys[event_index])
  else $error("event direction %0d is not the debounced state", debounce_fifo_event.word.press);

  a_event_in_matrix :
  assert property (@(posedge pclk) disable iff (!presetn)
    debounce_fifo_event.valid |-> 32'(debounce_fifo_event.word.row) < ROWS &&
      32'(debounce_fifo_event.word.col) < COLS)
  else $error("event for a key outside the matrix");

  a_change_reported :
  assert property (@(posedge pclk) disable iff (!presetn) owed_age_q <= REPORT_CYCLES)
  else $error("a debounced change not reported within %0d cycles", REPORT_CYCLES);

  a_keys_in_matrix :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown(debounce_regs_keys))
  else $error("debounced state unknown after reset");

  a_key_down_follows :
  assert property (@(posedge pclk) disable iff (!presetn)
    prev_valid_q |-> debounce_seq_key_down == $past(
    |debounce_regs_keys
  ))
  else $error("key-down flag is not the OR of the state a cycle earlier");

  // ----------------------------------------------- counterparts of the proof
  // A per-key model of the rule of Debounce: a guarded key holds its state
  // with its counter at 0; a state flips only on the N-th consecutive
  // differing sample, N as it is at that sample; each flip gives exactly one
  // event, in v + 2 + k for the k-th changed row of the column, ascending.
  logic             [    ROWS-1:0] model_state_q         [COLS];
  logic             [ COUNT_W-1:0] model_count_q         [COLS] [ROWS];
  logic             [ COUNT_W-1:0] flip_count;
  logic                            sample_in_matrix;
  logic             [    ROWS-1:0] column_state;
  logic             [    ROWS-1:0] column_next;
  logic             [    ROWS-1:0] column_flips;
  logic             [ COUNT_W-1:0] column_count          [ROWS];
  logic             [    ROWS-1:0] model_pending_q;
  logic             [    ROWS-1:0] model_pending_state_q;
  logic             [   COL_W-1:0] model_pending_col_q;
  logic             [   ROW_W-1:0] pending_lowest;
  kp_event_strobe_t                event_expected_q;
  logic             [MAX_KEYS-1:0] model_keys;

  assign flip_count = (regs_debounce_count == '0) ? COUNT_W'(1) : regs_debounce_count;
  assign sample_in_matrix = ghost_debounce_sample.valid && (int'(ghost_debounce_sample.col) < COLS);

  always_comb begin
    column_state = '0;
    for (int unsigned col = 0; col < COLS; col++) begin
      if (int'(ghost_debounce_sample.col) == col) column_state = model_state_q[col];
    end
    column_next  = column_state;
    column_flips = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      logic [COUNT_W-1:0] count;
      count = '0;
      for (int unsigned col = 0; col < COLS; col++) begin
        if (int'(ghost_debounce_sample.col) == col) count = model_count_q[col][row];
      end
      // The rule table, first match.
      if (ghost_debounce_sample.guard[row]) begin
        column_count[row] = '0;
      end else if (ghost_debounce_sample.rows[row] == column_state[row]) begin
        column_count[row] = '0;
      end else if ({1'b0, count} + 9'd1 >= {1'b0, flip_count}) begin
        column_count[row] = '0;
        column_next[row]  = ghost_debounce_sample.rows[row];
        column_flips[row] = 1'b1;
      end else begin
        column_count[row] = count + 1'b1;
      end
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_model
    always_ff @(posedge pclk or negedge presetn) begin
      if (!presetn) begin
        model_state_q[col] <= '0;
        for (int unsigned row = 0; row < ROWS; row++) model_count_q[col][row] <= '0;
      end else if (sample_in_matrix && (int'(ghost_debounce_sample.col) == col)) begin
        model_state_q[col] <= column_next;
        for (int unsigned row = 0; row < ROWS; row++) model_count_q[col][row] <= column_count[row];
      end
    end
  end

  always_comb begin
    pending_lowest = '0;
    for (int row = ROWS - 1; row >= 0; row--) begin
      if (model_pending_q[row]) pending_lowest = ROW_W'(row);
    end
  end

  always_comb begin
    model_keys = '0;
    for (int unsigned col = 0; col < COLS; col++) begin
      model_keys[col*MAX_ROWS+:MAX_ROWS] = MAX_ROWS'(model_state_q[col]);
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_pending_q       <= '0;
      model_pending_state_q <= '0;
      model_pending_col_q   <= '0;
      event_expected_q      <= '0;
    end else begin
      event_expected_q.valid <= (model_pending_q != '0);
      if (model_pending_q != '0) begin
        event_expected_q.word.press <= model_pending_state_q[pending_lowest];
        event_expected_q.word.row   <= pending_lowest;
        event_expected_q.word.col   <= model_pending_col_q;
      end
      if (sample_in_matrix) begin
        model_pending_q       <= column_flips;
        model_pending_state_q <= column_next;
        model_pending_col_q   <= ghost_debounce_sample.col;
      end else begin
        model_pending_q[pending_lowest] <= 1'b0;
      end
    end
  end

  a_keys_follow_rule :
  assert property (@(posedge pclk) disable iff (!presetn) debounce_regs_keys == model_keys)
  else $error("debounced state 0x%0h, the rule gives 0x%0h", debounce_regs_keys, model_keys);

  a_events_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    debounce_fifo_event.valid == event_expected_q.valid &&
      (!debounce_fifo_event.valid || debounce_fifo_event.word == event_expected_q.word))
  else
    $error(
      "event %0d 0x%0h, the rule gives %0d 0x%0h",
      debounce_fifo_event.valid,
      debounce_fifo_event.word,
      event_expected_q.valid,
      event_expected_q.word
    );

endmodule

bind keypad_scan_debounce keypad_scan_debounce_checker #(
  .ROWS(ROWS),
  .COLS(COLS)
) u_checker (.*);
