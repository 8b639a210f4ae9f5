// Top-level testbench of ps2_host: the block, the open-drain PS/2 lines
// (wired-AND of the device model and the block's output enables), the line
// trace for the sigrok-cli cross-check, the class-based test and the cycle
// watchdog. The simulation loop (main.cpp) marks each rising edge of pclk,
// reads the period and the cycle limit from two outputs and sets the exit
// code from the third.
module tb_ps2_host
  import ps2_tb_params_pkg::*;
(
  input  logic            cycle_toggle,
  output longint unsigned cycle_ps,
  output longint unsigned watchdog_cycles,
  output bit              run_failed
);
  import ps2_host_pkg::*;
  import ps2_tb_pkg::*;
  timeunit 1ps; timeprecision 1ps;

  logic irq;

  assign cycle_ps = TB_CYCLE_PS;

  // pclk with one model evaluation per cycle: the loop flips cycle_toggle at
  // each rising edge's time; pclk falls at once and rises in the NBA region
  // of the same time slot, so its low phase has no width. Nothing in the
  // block or the bench acts on the falling edge, the drive point half a cycle
  // later is a time slot of its own, and sampled values are those from before
  // the slot, as with a clock of two evaluations.
  logic pclk;
  bit   rise_toggle = 1'b0;

  always @(cycle_toggle) begin
    rise_toggle <= cycle_toggle;
  end

  assign pclk = cycle_toggle == rise_toggle;

  ps2_apb_if apb_if (.pclk(pclk));
  ps2_line_if line_if (.pclk(pclk));

  assign apb_if.irq     = irq;
  assign apb_if.presetn = line_if.presetn;
  assign line_if.irq    = irq;

  ps2_host #(
    .CLK_MHZ       (TB_CLK_MHZ),
    .FIFO_DEPTH    (TB_FIFO_DEPTH),
    .GLITCH_MAX    (TB_GLITCH_MAX),
    .TIMEOUT_US    (TB_TIMEOUT_US),
    .INHIBIT_US    (TB_INHIBIT_US),
    .SYNC_STAGES   (TB_SYNC_STAGES),
    .APB_ADDR_WIDTH(12),
    .TX_START_US   (TB_TX_START_US),
    .TX_FRAME_US   (TB_TX_FRAME_US)
  ) u_dut (
    .pclk         (pclk),
    .presetn      (line_if.presetn),
    .psel         (apb_if.psel),
    .penable      (apb_if.penable),
    .pwrite       (apb_if.pwrite),
    .paddr        (apb_if.paddr),
    .pwdata       (apb_if.pwdata),
    .pstrb        (apb_if.pstrb),
    .pprot        (apb_if.pprot),
    .prdata       (apb_if.prdata),
    .pready       (apb_if.pready),
    .pslverr      (apb_if.pslverr),
    .ps2_clk_i    (line_if.pin_clk),
    .ps2_data_i   (line_if.pin_data),
    .ps2_clk_oe_o (line_if.clk_oe),
    .ps2_data_oe_o(line_if.data_oe),
    .irq_o        (irq)
  );

  ps2_line_trace u_line_trace (
    .enable       (line_if.trace_enable),
    .ps2_clk_line (line_if.bus_clk),
    .ps2_data_line(line_if.bus_data)
  );

  // One timed wait, no per-cycle compare: a hang anywhere ends the run.
  initial begin
    watchdog_cycles = ps2_tests::watchdog_cycles();
    #(TB_CYCLE_PS * watchdog_cycles);
    $display("TEST FAILED: watchdog: cycle limit %0d reached at %0t", watchdog_cycles, $time);
    $fatal(1, "watchdog");
  end

  // The verdict stays "failed" until the test has finished with checks made
  // and no error.
  initial begin
    ps2_tests tests;
    run_failed = 1'b1;
    tests      = new(apb_if, line_if);
    tests.run();
    run_failed = ps2_tb_log::errors != 0 || ps2_tb_log::checks == 0;
    $finish;
  end
endmodule
