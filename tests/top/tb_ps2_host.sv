// Top-level testbench of ps2_host: clock, the block, the open-drain PS/2
// lines (wired-AND of the device model and the block's output enables), the
// line trace for the sigrok-cli cross-check, and the class-based test.
module tb_ps2_host;
  import ps2_host_pkg::*;
  import ps2_tb_params_pkg::*;
  import ps2_tb_pkg::*;
  timeunit 1ps; timeprecision 1ps;

  logic pclk;
  logic irq;

  ps2_apb_if apb_if (.pclk(pclk));
  ps2_line_if line_if (.pclk(pclk));

  assign apb_if.irq     = irq;
  assign apb_if.presetn = line_if.presetn;

  initial begin
    pclk = 1'b0;
    forever begin
      #(TB_CYCLE_PS / 2) pclk = 1'b1;
      #(TB_CYCLE_PS / 2) pclk = 1'b0;
    end
  end

  ps2_host #(
    .CLK_MHZ       (TB_CLK_MHZ),
    .FIFO_DEPTH    (TB_FIFO_DEPTH),
    .GLITCH_MAX    (TB_GLITCH_MAX),
    .TIMEOUT_US    (TB_TIMEOUT_US),
    .INHIBIT_US    (TB_INHIBIT_US),
    .SYNC_STAGES   (TB_SYNC_STAGES),
    .APB_ADDR_WIDTH(12)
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

  ps2_line_trace #(
    .FILE_NAME("build/tests/top/sigrok_lines.vcd")
  ) u_line_trace (
    .enable       (line_if.trace_enable),
    .ps2_clk_line (line_if.bus_clk),
    .ps2_data_line(line_if.bus_data)
  );

  initial begin
    ps2_tests tests;
    line_if.presetn = 1'b0;
    tests           = new(apb_if, line_if);
    tests.run();
    $finish;
  end
endmodule
