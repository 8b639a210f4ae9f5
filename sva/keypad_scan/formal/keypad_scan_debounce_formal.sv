// Proof properties of keypad_scan_debounce (SymbiYosys, k-induction) against
// a per-key model of the rule: a guarded key holds, a state flips only on the
// N-th consecutive differing sample (N of that sample), one event per flip in
// v + 2 + k for the k-th changed row, ascending; KEY_DOWN a cycle late.
module keypad_scan_debounce_formal
  import keypad_scan_pkg::*;
#(
  parameter  int unsigned ROWS       = 4,
  parameter  int unsigned COLS       = 4,
  localparam int unsigned RAM_WIDTH  = ROWS * COUNT_W,
  localparam int unsigned SAMPLE_GAP = ROWS + 2
) (
  input logic                             pclk,
  input logic                             presetn,
  input kp_guarded_t                      ghost_debounce_sample,
  input logic             [  COUNT_W-1:0] regs_debounce_count,
  input kp_event_strobe_t                 debounce_fifo_event,
  input logic             [ MAX_KEYS-1:0] debounce_regs_keys,
  input logic                             debounce_seq_key_down,
  input logic             [     COLS-1:0] count_valid_q,
  input logic             [RAM_WIDTH-1:0] ram_mem              [COLS],
  input logic             [ MAX_ROWS-1:0] rtl_pending_q,
  input logic             [ MAX_ROWS-1:0] rtl_pending_state_q,
  input logic             [    COL_W-1:0] rtl_pending_col_q
);

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  // Inputs at least ROWS + 2 cycles apart, of a column of the matrix, with
  // the bits above ROWS at 0.
  logic [7:0] since_sample_q;

  always_comb begin
    if (ghost_debounce_sample.valid) begin
      assume (int'(since_sample_q) >= SAMPLE_GAP);
      assume (int'(ghost_debounce_sample.col) < COLS);
      assume ((ghost_debounce_sample.rows >> ROWS) == '0);
      assume ((ghost_debounce_sample.guard >> ROWS) == '0);
    end
  end

  // ----------------------------------------------- the specification's model
  logic             [    ROWS-1:0] model_state_q       [COLS];
  logic             [ COUNT_W-1:0] model_count_q       [COLS] [ROWS];
  logic             [ COUNT_W-1:0] flip_count;
  logic             [    ROWS-1:0] column_state;
  logic             [    ROWS-1:0] column_next;
  logic             [    ROWS-1:0] column_flips;
  logic             [ COUNT_W-1:0] column_count        [ROWS];
  logic             [    ROWS-1:0] pending_q;
  logic             [    ROWS-1:0] pending_state_q;
  logic             [   COL_W-1:0] pending_col_q;
  logic             [   ROW_W-1:0] pending_lowest;
  kp_event_strobe_t                event_expected_q;
  logic             [MAX_KEYS-1:0] model_keys;
  logic                            key_down_expected_q;

  // A DEBOUNCE of 0 acts as 1.
  assign flip_count = (regs_debounce_count == '0) ? COUNT_W'(1) : regs_debounce_count;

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
      end else if (ghost_debounce_sample.valid && (int'(ghost_debounce_sample.col) == col)) begin
        model_state_q[col] <= column_next;
        for (int unsigned row = 0; row < ROWS; row++) model_count_q[col][row] <= column_count[row];
      end
    end
  end

  always_comb begin
    pending_lowest = '0;
    for (int row = ROWS - 1; row >= 0; row--) begin
      if (pending_q[row]) pending_lowest = ROW_W'(row);
    end
  end

  always_comb begin
    model_keys = '0;
    for (int unsigned col = 0; col < COLS; col++) begin
      model_keys[col*MAX_ROWS+:MAX_ROWS] = MAX_ROWS'(model_state_q[col]);
    end
  end

  // From v + 1 one changed row a cycle, lowest first, registered: the k-th
  // event in v + 2 + k.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      since_sample_q      <= '0;
      pending_q           <= '0;
      pending_state_q     <= '0;
      pending_col_q       <= '0;
      event_expected_q    <= '0;
      key_down_expected_q <= 1'b0;
    end else begin
      if (ghost_debounce_sample.valid) begin
        since_sample_q <= 8'd1;
      end else if (since_sample_q != 8'hFF) begin
        since_sample_q <= since_sample_q + 8'd1;
      end
      event_expected_q.valid <= (pending_q != '0);
      if (pending_q != '0) begin
        event_expected_q.word.press <= pending_state_q[pending_lowest];
        event_expected_q.word.row   <= pending_lowest;
        event_expected_q.word.col   <= pending_col_q;
      end
      if (ghost_debounce_sample.valid) begin
        pending_q       <= column_flips;
        pending_state_q <= column_next;
        pending_col_q   <= ghost_debounce_sample.col;
      end else begin
        pending_q[pending_lowest] <= 1'b0;
      end
      key_down_expected_q <= (model_keys != '0);
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      // Debounced state: the rule's, from v + 1.
      p_keys_are_model : assert (debounce_regs_keys == model_keys);
      p_key_down : assert (debounce_seq_key_down == key_down_expected_q);
      // Exactly one event per flip, in order, with its direction.
      p_event_valid : assert (debounce_fifo_event.valid == event_expected_q.valid);
      if (debounce_fifo_event.valid) begin
        p_event_word : assert (debounce_fifo_event.word == event_expected_q.word);
      end
      // Invariants that close the induction: the counters in the RAM are the
      // model's, a never-written column's counters count as 0; the rows
      // still to send are the model's.
      assert (rtl_pending_q == MAX_ROWS'(pending_q));
      if (pending_q != '0) begin
        assert (rtl_pending_state_q[ROWS-1:0] == pending_state_q);
        assert (rtl_pending_col_q == pending_col_q);
      end
      for (int unsigned col = 0; col < COLS; col++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          if (count_valid_q[col]) begin
            assert (ram_mem[col][row*COUNT_W+:COUNT_W] == model_count_q[col][row]);
          end else begin
            assert (model_count_q[col][row] == '0);
          end
        end
      end
    end
  end

endmodule

bind keypad_scan_debounce keypad_scan_debounce_formal #(
  .ROWS(ROWS),
  .COLS(COLS)
) u_debounce_formal (
  .pclk                 (pclk),
  .presetn              (presetn),
  .ghost_debounce_sample(ghost_debounce_sample),
  .regs_debounce_count  (regs_debounce_count),
  .debounce_fifo_event  (debounce_fifo_event),
  .debounce_regs_keys   (debounce_regs_keys),
  .debounce_seq_key_down(debounce_seq_key_down),
  .count_valid_q        (count_valid_q),
  .ram_mem              (u_counters.mem_q),
  .rtl_pending_q        (pending_q),
  .rtl_pending_state_q  (pending_state_q),
  .rtl_pending_col_q    (pending_col_q)
);
