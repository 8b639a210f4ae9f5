// Proof properties of keypad_scan_ghost_guard (SymbiYosys, k-induction): R
// the latest sample of each column; a key guarded exactly when GHOST_EN and it
// is a corner of a rectangle with three or four corners set in R, counted
// corner by corner; the guarded sample two cycles late; GHOST from R of n - 2.
module keypad_scan_ghost_guard_formal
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

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------------------ environment
  // The sequencer's contract: samples at least 2 x CLK_MHZ apart (three
  // cycles suffice here), of a column of the matrix, rows above ROWS at 0.
  logic valid_prev_q;
  logic valid_prev2_q;

  always_comb begin
    if (seq_ghost_sample.valid) begin
      assume (!valid_prev_q && !valid_prev2_q);
      assume (int'(seq_ghost_sample.col) < COLS);
      assume ((seq_ghost_sample.rows >> ROWS) == '0);
    end
  end

  // ----------------------------------------------- the specification's model
  logic [ROWS-1:0] model_raw_q[COLS];

  for (genvar col = 0; col < COLS; col++) begin : g_model_raw
    always_ff @(posedge pclk or negedge presetn) begin
      if (!presetn) begin
        model_raw_q[col] <= '0;
      end else if (seq_ghost_sample.valid && (int'(seq_ghost_sample.col) == col)) begin
        model_raw_q[col] <= seq_ghost_sample.rows[ROWS-1:0];
      end
    end
  end

  function automatic int unsigned corners(input logic [ROWS-1:0] raw[COLS], input int unsigned row1,
                                          input int unsigned row2, input int unsigned col1,
                                          input int unsigned col2);
    return int'(raw[col1][row1]) + int'(raw[col1][row2]) + int'(raw[col2][row1]) +
        int'(raw[col2][row2]);
  endfunction

  // Key (row, col) is a corner of a rectangle with three or four corners set.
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

  // In u + 1 (R already holds the sample of u) the verdict for u + 2.
  logic        [   COL_W-1:0] sample_col_q;
  logic        [MAX_ROWS-1:0] sample_rows_q;
  logic                       sample_valid_q;
  logic        [MAX_ROWS-1:0] guard_now;
  kp_guarded_t                guarded_expected_q;
  logic                       rect_prev_q;
  logic                       ghost_expected_q;

  always_comb begin
    guard_now = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      guard_now[row] = regs_ghost_en && in_rectangle(model_raw_q, row, int'(sample_col_q));
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      valid_prev_q       <= 1'b0;
      valid_prev2_q      <= 1'b0;
      sample_valid_q     <= 1'b0;
      sample_col_q       <= '0;
      sample_rows_q      <= '0;
      guarded_expected_q <= '0;
      rect_prev_q        <= 1'b0;
      ghost_expected_q   <= 1'b0;
    end else begin
      valid_prev_q             <= seq_ghost_sample.valid;
      valid_prev2_q            <= valid_prev_q;
      sample_valid_q           <= seq_ghost_sample.valid;
      guarded_expected_q.valid <= sample_valid_q;
      if (seq_ghost_sample.valid) begin
        sample_col_q  <= seq_ghost_sample.col;
        sample_rows_q <= seq_ghost_sample.rows;
      end
      if (sample_valid_q) begin
        guarded_expected_q.col   <= sample_col_q;
        guarded_expected_q.rows  <= sample_rows_q;
        guarded_expected_q.guard <= guard_now;
      end
      rect_prev_q      <= any_rectangle(model_raw_q);
      ghost_expected_q <= regs_ghost_en && rect_prev_q;
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      for (int unsigned col = 0; col < COLS; col++) begin
        assert (raw_q[col] == model_raw_q[col]);
      end
      p_guarded_valid : assert (ghost_debounce_sample.valid == guarded_expected_q.valid);
      if (ghost_debounce_sample.valid) begin
        p_guarded_sample :
        assert (ghost_debounce_sample.col == guarded_expected_q.col &&
                ghost_debounce_sample.rows == guarded_expected_q.rows);
        p_guard_rule : assert (ghost_debounce_sample.guard == guarded_expected_q.guard);
      end
      p_ghost_status : assert (ghost_regs_ghost == ghost_expected_q);
    end
  end

endmodule

bind keypad_scan_ghost_guard keypad_scan_ghost_guard_formal #(
  .ROWS(ROWS),
  .COLS(COLS)
) u_ghost_guard_formal (.*);
