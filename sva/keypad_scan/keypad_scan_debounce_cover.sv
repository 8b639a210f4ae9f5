// Cover points of keypad_scan_debounce for the coverage target: flips at N = 0,
// 1, 2 and 255, a glitch of N - 1 samples, a change on exactly the N-th, N
// lowered below a count, rows of one column flipping together, the guard holding
// a press, a release and a count, and counters read from random initial RAM.
module keypad_scan_debounce_cover
  import keypad_scan_pkg::*;
#(
  parameter int unsigned ROWS = 4
) (
  input logic                    pclk,
  input logic                    presetn,
  input logic                    sample_valid,
  input logic [        ROWS-1:0] sample_rows,
  input logic [        ROWS-1:0] sample_guard,
  input logic [        ROWS-1:0] column_state,
  input logic                    column_count_valid,
  input logic [ROWS*COUNT_W-1:0] ram_rd_data,
  input logic [     COUNT_W-1:0] regs_debounce_count,
  input logic [     COUNT_W-1:0] flip_at,
  input logic [        ROWS-1:0] changed
);

  // Per row of the sample: the counter as read, and what the sample does.
  logic [ROWS-1:0] glitch_ended;
  logic [ROWS-1:0] flip_exact;
  logic [ROWS-1:0] flip_lowered;
  logic [ROWS-1:0] guard_press;
  logic [ROWS-1:0] guard_release;
  logic [ROWS-1:0] guard_count;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      logic [COUNT_W-1:0] count;
      logic               differs;
      count              = column_count_valid ? ram_rd_data[row*COUNT_W+:COUNT_W] : '0;
      differs            = sample_rows[row] != column_state[row];
      glitch_ended[row]  = !sample_guard[row] && !differs && flip_at != '0 && count == flip_at;
      flip_exact[row]    = changed[row] && flip_at != '0 && count == flip_at;
      flip_lowered[row]  = changed[row] && count > flip_at;
      guard_press[row]   = sample_guard[row] && sample_rows[row] && !column_state[row];
      guard_release[row] = sample_guard[row] && !sample_rows[row] && column_state[row];
      guard_count[row]   = sample_guard[row] && differs && count != '0;
    end
  end

  c_db_flip_n_0 :
  cover property (@(posedge pclk) disable iff (!presetn)
    sample_valid && changed != '0 && regs_debounce_count == 8'd0);
  c_db_flip_n_1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    sample_valid && changed != '0 && regs_debounce_count == 8'd1);
  c_db_flip_n_2 :
  cover property (@(posedge pclk) disable iff (!presetn)
    sample_valid && changed != '0 && regs_debounce_count == 8'd2);
  c_db_flip_n_255 :
  cover property (@(posedge pclk) disable iff (!presetn)
    sample_valid && changed != '0 && regs_debounce_count == 8'd255);
  c_db_glitch_n_minus_1 :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && glitch_ended != '0);
  c_db_change_on_nth :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && flip_exact != '0);
  c_db_n_lowered :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && flip_lowered != '0);
  c_db_rows_flip_together :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && $countones(changed) >= 2);
  c_db_guard_holds_press :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && guard_press != '0);
  c_db_guard_holds_release :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && guard_release != '0);
  c_db_guard_clears_count :
  cover property (@(posedge pclk) disable iff (!presetn) sample_valid && guard_count != '0);
  c_db_random_initial_counters :
  cover property (@(posedge pclk) disable iff (!presetn)
    sample_valid && !column_count_valid && ram_rd_data != '0);

endmodule

bind keypad_scan_debounce keypad_scan_debounce_cover #(
  .ROWS(ROWS)
) u_debounce_cover (
  .pclk               (pclk),
  .presetn            (presetn),
  .sample_valid       (sample_valid),
  .sample_rows        (sample_rows),
  .sample_guard       (sample_guard),
  .column_state       (column_state),
  .column_count_valid (column_count_valid),
  .ram_rd_data        (ram_rd_data),
  .regs_debounce_count(regs_debounce_count),
  .flip_at            (flip_at),
  .changed            (changed)
);
