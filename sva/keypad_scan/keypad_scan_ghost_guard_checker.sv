// Bound checker of keypad_scan_ghost_guard: the guarded sample is the input
// sample two cycles later, guard bits only with GHOST_EN and only inside the
// matrix, and GHOST status only with GHOST_EN; and the properties of the
// formal proof (the specification's Formal proofs) at the end.
module keypad_scan_ghost_guard_checker
  import keypad_scan_pkg::*;
#(
  parameter int unsigned ROWS = 4,
  parameter int unsigned COLS = 4
) (
  input logic                   pclk,
  input logic                   presetn,
  input kp_sample_t             seq_ghost_sample,
  input logic                   regs_ghost_en,
  input kp_guarded_t            ghost_debounce_sample,
  input logic                   ghost_regs_ghost,
  input logic        [ROWS-1:0] raw_q                [COLS]
);

  a_guarded_is_sample :
  assert property (@(posedge pclk) disable iff (!presetn) ghost_debounce_sample.valid == $past(
    seq_ghost_sample.valid, 2
  ) && (!ghost_debounce_sample.valid || (ghost_debounce_sample.col == $past(
    seq_ghost_sample.col, 2
  ) && ghost_debounce_sample.rows == $past(
    seq_ghost_sample.rows, 2
  ))))
  else $error("guarded sample is not the input sample two cycles later");

  a_guard_needs_enable :
  assert property (@(posedge pclk) disable iff (!presetn) ghost_debounce_sample.valid && !$past(
    regs_ghost_en
  ) |-> ghost_debounce_sample.guard == '0)
  else $error("guard bits 0x%0h with GHOST_EN 0", ghost_debounce_sample.guard);

  a_guard_in_matrix :
  assert property (@(posedge pclk) disable iff (!presetn)
    ghost_debounce_sample.valid |-> (ghost_debounce_sample.guard >> ROWS) == '0)
  else $error("guard bits 0x%0h beyond ROWS", ghost_debounce_sample.guard);

  a_ghost_needs_enable :
  assert property (@(posedge pclk) disable iff (!presetn) ghost_regs_ghost |-> $past(regs_ghost_en))
  else $error("GHOST status with GHOST_EN 0");

  // ----------------------------------------------- counterparts of the proof
  // R is the latest sample of each column; a key is guarded exactly when it
  // is a corner of a rectangle with three or four corners set in R (its own
  // column just replaced), counted corner by corner; GHOST is GHOST_EN of
  // n - 1 and a rectangle in R of n - 2.
  logic        [    ROWS-1:0] model_raw_q          [COLS];
  logic        [   COL_W-1:0] sample_col_q;
  logic        [MAX_ROWS-1:0] sample_rows_q;
  logic                       sample_valid_q;
  logic                       sample_in_matrix_q;
  logic        [MAX_ROWS-1:0] guard_now;
  kp_guarded_t                guarded_expected_q;
  logic                       expected_in_matrix_q;
  logic                       rect_prev_q;
  logic                       ghost_expected_q;

  function automatic int unsigned corners(input logic [ROWS-1:0] raw[COLS], input int unsigned row1,
                                          input int unsigned row2, input int unsigned col1,
                                          input int unsigned col2);
    return int'(raw[col1][row1]) + int'(raw[col1][row2]) + int'(raw[col2][row1]) +
        int'(raw[col2][row2]);
  endfunction

  function automatic logic in_rectangle(input logic [ROWS-1:0] raw[COLS], input int unsigned row,
                                        input int unsigned col);
    logic found;
    found = 1'b0;
    for (int unsigned row2 = 0; row2 < ROWS; row2++) begin
      for (int unsigned col2 = 0; col2 < COLS; col2++) begin
        if (row2 != row && col2 != col && corners(raw, row, row2, col, col2) >= 3) found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic any_rectangle(input logic [ROWS-1:0] raw[COLS]);
    logic found;
    found = 1'b0;
    for (int unsigned row1 = 0; row1 < ROWS; row1++) begin
      for (int unsigned row2 = row1 + 1; row2 < ROWS; row2++) begin
        for (int unsigned col1 = 0; col1 < COLS; col1++) begin
          for (int unsigned col2 = col1 + 1; col2 < COLS; col2++) begin
            if (corners(raw, row1, row2, col1, col2) >= 3) found = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  always_comb begin
    guard_now = '0;
    if (sample_in_matrix_q) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        guard_now[row] = regs_ghost_en && in_rectangle(model_raw_q, row, int'(sample_col_q));
      end
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_model_raw
    always_ff @(posedge pclk or negedge presetn) begin
      if (!presetn) begin
        model_raw_q[col] <= '0;
      end else if (seq_ghost_sample.valid && (int'(seq_ghost_sample.col) == col)) begin
        model_raw_q[col] <= seq_ghost_sample.rows[ROWS-1:0];
      end
    end

    a_raw_is_latest_sample :
    assert property (@(posedge pclk) disable iff (!presetn) raw_q[col] == model_raw_q[col])
    else
      $error("R column %0d is 0x%0h, its latest sample 0x%0h", col, raw_q[col], model_raw_q[col]);
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      sample_valid_q       <= 1'b0;
      sample_in_matrix_q   <= 1'b0;
      sample_col_q         <= '0;
      sample_rows_q        <= '0;
      guarded_expected_q   <= '0;
      expected_in_matrix_q <= 1'b0;
      rect_prev_q          <= 1'b0;
      ghost_expected_q     <= 1'b0;
    end else begin
      sample_valid_q           <= seq_ghost_sample.valid;
      guarded_expected_q.valid <= sample_valid_q;
      if (seq_ghost_sample.valid) begin
        sample_col_q       <= seq_ghost_sample.col;
        sample_rows_q      <= seq_ghost_sample.rows;
        sample_in_matrix_q <= int'(seq_ghost_sample.col) < COLS;
      end
      if (sample_valid_q) begin
        guarded_expected_q.col   <= sample_col_q;
        guarded_expected_q.rows  <= sample_rows_q;
        guarded_expected_q.guard <= guard_now;
        expected_in_matrix_q     <= sample_in_matrix_q;
      end
      rect_prev_q      <= any_rectangle(model_raw_q);
      ghost_expected_q <= regs_ghost_en && rect_prev_q;
    end
  end

  a_guarded_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    ghost_debounce_sample.valid == guarded_expected_q.valid && (!ghost_debounce_sample.valid ||
      (ghost_debounce_sample.col == guarded_expected_q.col &&
       ghost_debounce_sample.rows == guarded_expected_q.rows)))
  else $error("guarded sample is not the sample two cycles earlier");

  a_guard_rule :
  assert property (@(posedge pclk) disable iff (!presetn)
    ghost_debounce_sample.valid && expected_in_matrix_q |->
      ghost_debounce_sample.guard == guarded_expected_q.guard)
  else
    $error(
      "guard 0x%0h at column %0d, the rectangles of R give 0x%0h",
      ghost_debounce_sample.guard,
      ghost_debounce_sample.col,
      guarded_expected_q.guard
    );

  a_ghost_exact :
  assert property (@(posedge pclk) disable iff (!presetn) ghost_regs_ghost == ghost_expected_q)
  else
    $error(
      "GHOST %0d, GHOST_EN and the rectangles of R give %0d", ghost_regs_ghost, ghost_expected_q
    );

endmodule

bind keypad_scan_ghost_guard keypad_scan_ghost_guard_checker #(
  .ROWS(ROWS),
  .COLS(COLS)
) u_checker (.*);
