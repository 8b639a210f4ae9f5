// Cover points of keypad_scan_ghost_guard for the coverage target: the
// specification's examples with their guarded keys, each corner as the third
// to close, a released key guarded (a rectangle of three corners), GHOST_EN 0
// and 1, GHOST rise and fall, ROWS or COLS 1, the far corner of an 8 x 8 matrix.
module keypad_scan_ghost_guard_cover
  import keypad_scan_pkg::*;
#(
  parameter int unsigned ROWS = 4,
  parameter int unsigned COLS = 4
) (
  input logic                      pclk,
  input logic                      presetn,
  input kp_sample_t                seq_ghost_sample,
  input logic                      regs_ghost_en,
  input logic       [    ROWS-1:0] raw_q           [COLS],
  input logic                      valid_s1_q,
  input logic       [   COL_W-1:0] col_s1_q,
  input logic       [MAX_ROWS-1:0] rows_s1_q,
  input logic       [MAX_ROWS-1:0] guard_s2,
  input logic                      ghost_regs_ghost
);

  // Corner positions of a rectangle (r1 < r2, c1 < c2).
  localparam int unsigned LOW_LOW = 0;  // (r1, c1)
  localparam int unsigned LOW_HIGH = 1;  // (r1, c2)
  localparam int unsigned HIGH_LOW = 2;  // (r2, c1)
  localparam int unsigned HIGH_HIGH = 3;  // (r2, c2)

  // The specification's examples as R (bit c x 8 + r) and their guarded keys.
  localparam int unsigned EXAMPLES = 5;
  localparam logic [63:0] EXAMPLE_R[EXAMPLES] = '{
    64'h0000_0000_0400_0303,
    64'h0000_0000_0000_0103,
    64'h0000_0000_0001_0201,
    64'h0000_0000_0003_0303,
    64'h0000_0000_000C_0003
  };
  localparam logic [63:0] EXAMPLE_GUARDED[EXAMPLES] = '{
    64'h0000_0000_0000_0303,
    64'h0000_0000_0000_0303,
    64'h0000_0000_0000_0000,
    64'h0000_0000_0003_0303,
    64'h0000_0000_0000_0000
  };

  logic [        63:0] raw_bitmap;
  logic                rect_exists;
  logic [         3:0] third_corner;
  logic [EXAMPLES-1:0] example_seen;

  always_comb begin
    raw_bitmap = '0;
    for (int col = 0; col < COLS; col++) raw_bitmap[col*8+:8] = 8'(raw_q[col]);
  end

  // A rectangle with at least three corners at 1 anywhere in R.
  always_comb begin
    rect_exists = 1'b0;
    for (int r1 = 0; r1 < ROWS; r1++) begin
      for (int r2 = r1 + 1; r2 < ROWS; r2++) begin
        for (int c1 = 0; c1 < COLS; c1++) begin
          for (int c2 = c1 + 1; c2 < COLS; c2++) begin
            if (32'(raw_q[c1][r1]) + 32'(raw_q[c1][r2]) + 32'(raw_q[c2][r1])
                + 32'(raw_q[c2][r2]) >= 3) begin
              rect_exists = 1'b1;
            end
          end
        end
      end
    end
  end

  // A sample (cycle u, R not yet written) that brings a rectangle from two
  // corners to three by closing one corner of its own column.
  always_comb begin
    third_corner = '0;
    for (int r1 = 0; r1 < ROWS; r1++) begin
      for (int r2 = r1 + 1; r2 < ROWS; r2++) begin
        for (int c1 = 0; c1 < COLS; c1++) begin
          for (int c2 = c1 + 1; c2 < COLS; c2++) begin
            logic [3:0] corners_old;
            logic [3:0] corners_new;
            corners_old = {raw_q[c2][r2], raw_q[c1][r2], raw_q[c2][r1], raw_q[c1][r1]};
            corners_new = corners_old;
            if (seq_ghost_sample.col == COL_W'(c1)) begin
              corners_new[LOW_LOW]  = seq_ghost_sample.rows[r1];
              corners_new[HIGH_LOW] = seq_ghost_sample.rows[r2];
            end
            if (seq_ghost_sample.col == COL_W'(c2)) begin
              corners_new[LOW_HIGH]  = seq_ghost_sample.rows[r1];
              corners_new[HIGH_HIGH] = seq_ghost_sample.rows[r2];
            end
            if ($countones(
                corners_old
              ) == 2 && $countones(
                corners_new
              ) == 3 && $countones(
                corners_new & ~corners_old
              ) == 1) begin
              third_corner = third_corner | (corners_new & ~corners_old);
            end
          end
        end
      end
    end
  end

  // The guard of a sample (stage 2) judged on an example's R, as listed.
  always_comb begin
    for (int example = 0; example < EXAMPLES; example++) begin
      example_seen[example] = valid_s1_q && regs_ghost_en && raw_bitmap == EXAMPLE_R[example]
        && guard_s2 == EXAMPLE_GUARDED[example][col_s1_q*8+:8];
    end
  end

  if (ROWS >= 4 && COLS >= 4) begin : g_examples
    c_ghost_example_1 :
    cover property (@(posedge pclk) disable iff (!presetn) example_seen[0]);
    c_ghost_example_2 :
    cover property (@(posedge pclk) disable iff (!presetn) example_seen[1]);
    c_ghost_example_3 :
    cover property (@(posedge pclk) disable iff (!presetn) example_seen[2]);
    c_ghost_example_4 :
    cover property (@(posedge pclk) disable iff (!presetn) example_seen[3]);
    c_ghost_example_5 :
    cover property (@(posedge pclk) disable iff (!presetn) example_seen[4]);
  end

  c_ghost_third_corner_low_low :
  cover property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid && third_corner[LOW_LOW]);
  c_ghost_third_corner_low_high :
  cover property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid && third_corner[LOW_HIGH]);
  c_ghost_third_corner_high_low :
  cover property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid && third_corner[HIGH_LOW]);
  c_ghost_third_corner_high_high :
  cover property (@(posedge pclk) disable iff (!presetn)
    seq_ghost_sample.valid && third_corner[HIGH_HIGH]);

  c_ghost_stale_rectangle :
  cover property (@(posedge pclk) disable iff (!presetn)
    valid_s1_q && (guard_s2 & ~rows_s1_q) != '0);
  c_ghost_en_off_rectangle :
  cover property (@(posedge pclk) disable iff (!presetn)
    valid_s1_q && !regs_ghost_en && rect_exists);
  c_ghost_en_on_guard :
  cover property (@(posedge pclk) disable iff (!presetn)
    valid_s1_q && regs_ghost_en && guard_s2 != '0);
  c_ghost_status_rise :
  cover property (@(posedge pclk) disable iff (!presetn) $rose(ghost_regs_ghost));
  c_ghost_status_fall :
  cover property (@(posedge pclk) disable iff (!presetn) $fell(ghost_regs_ghost));

  if (ROWS < 2 || COLS < 2) begin : g_single_line
    c_ghost_single_line :
    cover property (@(posedge pclk) disable iff (!presetn)
      valid_s1_q && regs_ghost_en && rows_s1_q != '0);
  end

  if (ROWS == 8 && COLS == 8) begin : g_largest
    c_ghost_8x8_far_corner :
    cover property (@(posedge pclk) disable iff (!presetn)
      valid_s1_q && col_s1_q == 3'd7 && guard_s2[7]);
  end

endmodule

bind keypad_scan_ghost_guard keypad_scan_ghost_guard_cover #(
  .ROWS(ROWS),
  .COLS(COLS)
) u_ghost_guard_cover (
  .pclk            (pclk),
  .presetn         (presetn),
  .seq_ghost_sample(seq_ghost_sample),
  .regs_ghost_en   (regs_ghost_en),
  .raw_q           (raw_q),
  .valid_s1_q      (valid_s1_q),
  .col_s1_q        (col_s1_q),
  .rows_s1_q       (rows_s1_q),
  .guard_s2        (guard_s2),
  .ghost_regs_ghost(ghost_regs_ghost)
);
