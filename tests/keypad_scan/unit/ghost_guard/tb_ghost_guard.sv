// Unit test of keypad_scan_ghost_guard at 4 x 4, 8 x 8 and 8 x 1 (no rectangle
// possible): every rectangle with every three corners in every order and all
// four, GHOST_EN switched, the specification's five examples, random samples.
// Guarded samples and GHOST are compared every cycle with the ghost guard model;
// rectangle corners and each example's guarded keys are also checked directly.
module tb_ghost_guard;
  import keypad_scan_pkg::*;

  `include "kp_model.svh"

  localparam int unsigned DUT_COUNT = 3;
  localparam int unsigned DUT_ROWS[DUT_COUNT] = '{4, 8, 8};
  localparam int unsigned DUT_COLS[DUT_COUNT] = '{4, 8, 1};
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned RANDOM_SAMPLES = 20_000;

  logic        pclk;
  logic        presetn  [DUT_COUNT];
  kp_sample_t  sample_in[DUT_COUNT];
  logic        ghost_en [DUT_COUNT];
  kp_guarded_t guarded  [DUT_COUNT];
  logic        ghost_out[DUT_COUNT];

  for (genvar dut = 0; dut < DUT_COUNT; dut++) begin : g_dut
    keypad_scan_ghost_guard #(
      .ROWS(DUT_ROWS[dut]),
      .COLS(DUT_COLS[dut])
    ) u_dut (
      .pclk                 (pclk),
      .presetn              (presetn[dut]),
      .seq_ghost_sample     (sample_in[dut]),
      .regs_ghost_en        (ghost_en[dut]),
      .ghost_debounce_sample(guarded[dut]),
      .ghost_regs_ghost     (ghost_out[dut])
    );
  end

  kpm_ghost    models   [DUT_COUNT];
  int unsigned errors;
  int unsigned checks;
  int unsigned scenarios[DUT_COUNT];
  longint      cycle;

  initial begin
    pclk = 1'b0;
    forever #5 pclk = ~pclk;
  end

  initial begin
    #(64'd10 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // Every cycle: outputs against the models, then the models step.
  always @(posedge pclk) begin
    cycle++;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      kpm_sample_t sample;
      if (presetn[dut] !== 1'b1) begin
        models[dut].reset();
        continue;
      end
      checks++;
      if (guarded[dut].valid !== models[dut].guarded.valid ||
          (models[dut].guarded.valid &&
           (guarded[dut].col !== models[dut].guarded.col ||
            guarded[dut].rows !== models[dut].guarded.rows ||
            guarded[dut].guard !== models[dut].guarded.guard))) begin
        error($sformatf(
              "%0dx%0d: guarded sample %p, model %p",
              DUT_ROWS[dut],
              DUT_COLS[dut],
              guarded[dut],
              models[dut].guarded
              ));
      end
      if (ghost_out[dut] !== models[dut].ghost) begin
        error($sformatf(
              "%0dx%0d: GHOST %b, model %b",
              DUT_ROWS[dut],
              DUT_COLS[dut],
              ghost_out[dut],
              models[dut].ghost
              ));
      end
      sample = '{
        valid: sample_in[dut].valid,
        col: sample_in[dut].col,
        rows: sample_in[dut].rows
      };
      models[dut].step(sample, ghost_en[dut]);
    end
  end

  // ------------------------------------------------------------- stimulus
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge pclk);
  endtask

  // One sample of column col with the given rows, then the gap to the next.
  task automatic send(int dut, int unsigned col, logic [7:0] rows, int unsigned gap = 3);
    sample_in[dut] = '{valid: 1'b1, col: COL_W'(col), rows: rows};
    wait_cycles(1);
    sample_in[dut] = '0;
    wait_cycles(gap);
  endtask

  // The verdict for the sample just sent, once it is out (two cycles later).
  task automatic expect_guard(int dut, logic [7:0] expected, string what);
    checks++;
    if (guarded[dut].valid !== 1'b1) begin
      error($sformatf("%0dx%0d: %s: no guarded sample", DUT_ROWS[dut], DUT_COLS[dut], what));
    end else if ((guarded[dut].guard & expected) !== expected) begin
      error($sformatf(
            "%0dx%0d: %s: guard 0x%02h lacks corners 0x%02h",
            DUT_ROWS[dut],
            DUT_COLS[dut],
            what,
            guarded[dut].guard,
            expected
            ));
    end
  endtask

  task automatic clear_matrix(int dut);
    for (int col = 0; col < DUT_COLS[dut]; col++) send(dut, col, 8'h00);
  endtask

  // Corners of rectangle (r1, r2, c1, c2) as bits: 0 = (r1, c1), 1 = (r1, c2),
  // 2 = (r2, c1), 3 = (r2, c2). Added one by one in the given order, each
  // addition a sample of that corner's column; the third must guard the
  // corners of its column.
  task automatic rectangle(int dut, int unsigned r1, int unsigned r2, int unsigned c1,
                           int unsigned c2, int unsigned order[], bit enable);
    logic [7:0] col_rows[2];
    ghost_en[dut] = enable;
    clear_matrix(dut);
    col_rows[0] = '0;
    col_rows[1] = '0;
    foreach (order[i]) begin
      int unsigned corner;
      int unsigned side;
      corner = order[i];
      side = corner % 2;
      col_rows[side][(corner<2)?r1 : r2] = 1'b1;
      sample_in[dut] = '{valid: 1'b1, col: COL_W'(side ? c2 : c1), rows: col_rows[side]};
      wait_cycles(1);
      sample_in[dut] = '0;
      wait_cycles(1);
      if (i >= 2 && enable) begin
        expect_guard(dut, col_rows[side], $sformatf(
                     "rectangle rows %0d,%0d cols %0d,%0d order %p", r1, r2, c1, c2, order));
      end
      wait_cycles(2);
    end
    // STATUS.GHOST two registered stages after R.
    wait_cycles(2);
    checks++;
    if (ghost_out[dut] !== enable) begin
      error($sformatf(
            "%0dx%0d: GHOST %b with a rectangle and GHOST_EN %b",
            DUT_ROWS[dut],
            DUT_COLS[dut],
            ghost_out[dut],
            enable
            ));
    end
    scenarios[dut]++;
  endtask

  task automatic every_rectangle(int dut);
    int unsigned orders[6][3] = '{
      '{0, 1, 2},
      '{0, 2, 1},
      '{1, 0, 2},
      '{1, 2, 0},
      '{2, 0, 1},
      '{2, 1, 0}
    };
    for (int r1 = 0; r1 < DUT_ROWS[dut]; r1++) begin
      for (int r2 = r1 + 1; r2 < DUT_ROWS[dut]; r2++) begin
        for (int c1 = 0; c1 < DUT_COLS[dut]; c1++) begin
          for (int c2 = c1 + 1; c2 < DUT_COLS[dut]; c2++) begin
            for (int missing = 0; missing < 4; missing++) begin
              for (int o = 0; o < 6; o++) begin
                int unsigned corners[ 4] = '{0, 1, 2, 3};
                int unsigned present[ 3];
                int unsigned order  [];
                int          k;
                k = 0;
                foreach (corners[j]) if (corners[j] != missing) present[k++] = corners[j];
                order = new[3];
                for (int j = 0; j < 3; j++) order[j] = present[orders[o][j]];
                rectangle(dut, r1, r2, c1, c2, order, ($urandom_range(7, 0) != 0));
              end
            end
            begin
              int unsigned order[];
              order = new[4];
              order = '{3, 0, 2, 1};
              order.shuffle();
              rectangle(dut, r1, r2, c1, c2, order, 1'b1);
            end
          end
        end
      end
    end
  endtask

  // The specification's five examples of the ghost guard: R loaded column by
  // column, then every column sampled again with the same rows; the guard of
  // each sample must be exactly the keys the example lists as guarded in it.
  task automatic spec_examples(int dut);
    logic [7:0] example_rows[5][4] = '{
      '{8'h03, 8'h03, 8'h00, 8'h04},
      '{8'h03, 8'h01, 8'h00, 8'h00},
      '{8'h01, 8'h02, 8'h01, 8'h00},
      '{8'h03, 8'h03, 8'h03, 8'h00},
      '{8'h03, 8'h00, 8'h0C, 8'h00}
    };
    logic [7:0] example_guarded[5][4] = '{
      '{8'h03, 8'h03, 8'h00, 8'h00},
      '{8'h03, 8'h03, 8'h00, 8'h00},
      '{8'h00, 8'h00, 8'h00, 8'h00},
      '{8'h03, 8'h03, 8'h03, 8'h00},
      '{8'h00, 8'h00, 8'h00, 8'h00}
    };
    ghost_en[dut] = 1'b1;
    for (int example = 0; example < 5; example++) begin
      clear_matrix(dut);
      for (int col = 0; col < 4; col++) send(dut, col, example_rows[example][col]);
      for (int col = 0; col < 4; col++) begin
        sample_in[dut] = '{valid: 1'b1, col: COL_W'(col), rows: example_rows[example][col]};
        wait_cycles(1);
        sample_in[dut] = '0;
        wait_cycles(1);
        checks++;
        if (guarded[dut].valid !== 1'b1 || guarded[dut].guard !== example_guarded[example][col])
        begin
          error($sformatf(
                "%0dx%0d: example %0d, column %0d: guard 0x%02h, expected 0x%02h",
                DUT_ROWS[dut],
                DUT_COLS[dut],
                example + 1,
                col,
                guarded[dut].guard,
                example_guarded[example][col]
                ));
        end
        wait_cycles(2);
      end
    end
    clear_matrix(dut);
  endtask

  task automatic random_samples(int dut, int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [7:0] rows;
      rows = '0;
      for (int row = 0; row < DUT_ROWS[dut]; row++) rows[row] = ($urandom_range(99, 0) < 30);
      if ($urandom_range(199, 0) == 0) ghost_en[dut] = !ghost_en[dut];
      send(dut, $urandom_range(DUT_COLS[dut] - 1, 0), rows, $urandom_range(6, 2));
    end
  endtask

  // A reset with a rectangle in R clears it.
  task automatic reset_in_operation(int dut);
    rectangle(dut, 0, 1, 0, DUT_COLS[dut] - 1, '{0, 1, 3, 2}, 1'b1);
    presetn[dut] = 1'b0;
    wait_cycles(3);
    presetn[dut] = 1'b1;
    wait_cycles(4);
    checks++;
    if (ghost_out[dut] !== 1'b0) error("GHOST after reset");
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    checks = 0;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      presetn[dut]   = 1'b0;
      models[dut]    = new(DUT_ROWS[dut], DUT_COLS[dut]);
      sample_in[dut] = '0;
      ghost_en[dut]  = 1'b1;
      scenarios[dut] = 0;
    end
    wait_cycles(4);
    for (int dut = 0; dut < DUT_COUNT; dut++) presetn[dut] = 1'b1;
    wait_cycles(2);
    fork
      begin
        spec_examples(0);
        every_rectangle(0);
        reset_in_operation(0);
        random_samples(0, RANDOM_SAMPLES);
      end
      begin
        spec_examples(1);
        every_rectangle(1);
        random_samples(1, RANDOM_SAMPLES);
      end
      begin
        random_samples(2, RANDOM_SAMPLES / 4);
      end
    join
    wait_cycles(8);
    $display("rectangle scenarios: 4x4 %0d, 8x8 %0d; %0d checks, %0d errors", scenarios[0],
             scenarios[1], checks, errors);
    // 4 x 4: 36 rectangles x 25 orders, and one more for the reset case.
    if (scenarios[0] != 36 * 25 + 1 || scenarios[1] != 784 * 25)
      error("not every rectangle was run");
    if (errors == 0) $display("TEST PASSED: ghost guard");
    else $display("TEST FAILED: ghost guard: %0d errors", errors);
    $finish;
  end
endmodule
