// Unit test of keypad_scan_sync_cell at STAGES 2 and 8 (RESET_VALUE 1, as for
// the rows) and STAGES 3 (RESET_VALUE 0): the reset value in reset and for
// STAGES cycles after it, then the input of exactly STAGES cycles earlier;
// resets with the chain holding the other value, one-cycle pulses and random
// levels, checked every cycle against a shift-register model.
module tb_sync_cell;

  localparam int unsigned DUT_COUNT = 3;
  localparam int unsigned DUT_STAGES[DUT_COUNT] = '{2, 8, 3};
  localparam logic DUT_RESET_VALUE[DUT_COUNT] = '{1'b1, 1'b1, 1'b0};
  localparam int unsigned MAX_STAGES = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 20_000;

  logic        pclk;
  logic        presetn      [DUT_COUNT];
  logic        async_in     [DUT_COUNT];
  logic        sync_out     [DUT_COUNT];
  // Model: chain[k] is the flop k of the chain after the last edge.
  logic        chain        [DUT_COUNT] [MAX_STAGES];
  int unsigned errors;
  int unsigned checks;
  int unsigned edges_through[DUT_COUNT];
  longint      cycle;

  for (genvar dut = 0; dut < DUT_COUNT; dut++) begin : g_dut
    keypad_scan_sync_cell #(
      .STAGES     (DUT_STAGES[dut]),
      .RESET_VALUE(DUT_RESET_VALUE[dut])
    ) u_dut (
      .pclk   (pclk),
      .presetn(presetn[dut]),
      .async_i(async_in[dut]),
      .sync_o (sync_out[dut])
    );
  end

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

  // The model moves at each rising edge; an asynchronous reset fills the
  // chain with the reset value at once.
  always @(posedge pclk) begin
    cycle++;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      if (presetn[dut] !== 1'b1) begin
        for (int k = 0; k < MAX_STAGES; k++) chain[dut][k] = DUT_RESET_VALUE[dut];
      end else begin
        if (async_in[dut] != chain[dut][0] && chain[dut][DUT_STAGES[dut]-1] != async_in[dut])
          edges_through[dut]++;
        for (int k = MAX_STAGES - 1; k > 0; k--) chain[dut][k] = chain[dut][k-1];
        chain[dut][0] = async_in[dut];
      end
    end
  end

  for (genvar dut = 0; dut < DUT_COUNT; dut++) begin : g_reset_fill
    always @(negedge presetn[dut]) begin
      for (int k = 0; k < MAX_STAGES; k++) chain[dut][k] = DUT_RESET_VALUE[dut];
    end
  end

  // Checked between edges, once the outputs have settled.
  always @(negedge pclk) begin
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      if (cycle < 2) continue;
      checks++;
      if (sync_out[dut] !== chain[dut][DUT_STAGES[dut]-1]) begin
        error($sformatf(
              "STAGES %0d: sync_o %b, model %b (reset %b)",
              DUT_STAGES[dut],
              sync_out[dut],
              chain[dut][DUT_STAGES[dut]-1],
              !presetn[dut]
              ));
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge pclk);
  endtask

  task automatic run_dut(int dut);
    // A reset with the chain holding the other value, in the middle of the
    // cycle, then the first STAGES cycles after it.
    for (int i = 0; i < 4; i++) begin
      async_in[dut] = !DUT_RESET_VALUE[dut];
      wait_cycles(DUT_STAGES[dut] + 2);
      #2 presetn[dut] = 1'b0;
      wait_cycles(2);
      presetn[dut] = 1'b1;
      wait_cycles(i);
      async_in[dut] = DUT_RESET_VALUE[dut];
      wait_cycles(DUT_STAGES[dut] + 2);
    end
    // One-cycle pulses each way.
    for (int i = 0; i < 8; i++) begin
      async_in[dut] = !async_in[dut];
      wait_cycles(1);
      async_in[dut] = !async_in[dut];
      wait_cycles(DUT_STAGES[dut] + i);
    end
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if ($urandom_range(3, 0) == 0) async_in[dut] = !async_in[dut];
      if ($urandom_range(999, 0) == 0) begin
        // Asserted between the check points, as an asynchronous reset may be.
        #2 presetn[dut] = 1'b0;
        wait_cycles($urandom_range(3, 1));
        presetn[dut] = 1'b1;
      end
      wait_cycles(1);
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    checks = 0;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      presetn[dut]       = 1'b0;
      async_in[dut]      = DUT_RESET_VALUE[dut];
      edges_through[dut] = 0;
    end
    wait_cycles(4);
    for (int dut = 0; dut < DUT_COUNT; dut++) presetn[dut] = 1'b1;
    fork
      run_dut(0);
      run_dut(1);
      run_dut(2);
    join
    wait_cycles(16);
    $display("edges through: %0d, %0d, %0d; %0d checks, %0d errors", edges_through[0],
             edges_through[1], edges_through[2], checks, errors);
    if (errors == 0) $display("TEST PASSED: synchronizer cell");
    else $display("TEST FAILED: synchronizer cell: %0d errors", errors);
    $finish;
  end
endmodule
