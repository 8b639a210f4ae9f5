// Top-level corner tests of the uart on the top bench's environment: a W1C
// clear swept across its set (CTS_CHANGE through the synchronizer), zero
// clamps, a reset with data on an idle bus, LEVEL and STATUS at a TX FIFO
// pop, refusals while TX_BUSY with TX_EN 0, RX_EN cleared around a stop
// bit's sample point.
`include "uart_tb_params.svh"
`include "uart_tb_ifs.svh"

package tb_uart_corners_pkg;
  import uart_tb_params_pkg::*;
  timeunit 1ps; timeprecision 1ps;

  `include "uart_tb_log.svh"
  `include "uart_remote.svh"
  `include "uart_ref_model.svh"
  `include "uart_apb_driver.svh"
  `include "uart_env.svh"

  class corner_tests;
    localparam int unsigned RESET_CYCLES = 12;
    localparam int SWEEP_LOW = -3;
    localparam int SWEEP_HIGH = 3;
    // The registers whose value the model knows at any time.
    localparam bit [11:0] KNOWN_REGS[13] = '{
      REG_ID,
      REG_PARAM0,
      REG_PARAM1,
      REG_CTRL,
      REG_FORMAT,
      REG_BAUD,
      REG_CMD,
      REG_RX_THRESH,
      REG_TX_THRESH,
      REG_RTS_THRESH,
      REG_RX_TIMEOUT,
      REG_IRQ_ENABLE,
      REG_TX_DATA
    };

    uart_env             env;
    virtual uart_line_if line_vif;

    function new(virtual uart_apb_if apb_vif, virtual uart_line_if line_vif);
      this.line_vif = line_vif;
      env           = new(apb_vif, line_vif);
    endfunction

    task automatic irq_write(bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] rdata;
      bit        slverr;
      env.apb.transfer(1'b1, REG_IRQ_STATUS, wdata, strb, rdata, slverr);
      uart_tb_log::check_eq("PSLVERR of an IRQ_STATUS write", 0, slverr);
    endtask

    // STATUS.CTS follows a pin change in cycle p from cycle p + SYNC_STAGES
    // (a read returns the value of its setup phase).
    task automatic test_cts_timing();
      for (int early = 0; early < 2; early++) begin
        longint unsigned        toggle;
        bit              [31:0] value;
        bit                     asserted;
        toggle   = uart_tb_cycle() + 8;
        asserted = line_vif.cts_n;
        fork
          begin
            env.wait_until(toggle);
            line_vif.cts_n = !line_vif.cts_n;
          end
          begin
            env.wait_until(toggle + TB_SYNC_STAGES - early);
            env.status(value);
          end
        join
        uart_tb_log::check_eq(
          $sformatf("STATUS.CTS read %0d cycles after the pin change", TB_SYNC_STAGES - early),
          early ? !asserted : asserted, value[ST_CTS]);
        env.wait_cycles(8);
      end
    endtask

    // CTS_CHANGE is set by the change of STATUS.CTS in cycle E (visible
    // from E + 1) and cleared by a W1C access phase in cycle A; a set and a
    // clear in the same cycle leave it set, so it reads 1 after the pair
    // exactly when E >= A.
    task automatic test_w1c_with_set();
      for (int offset = SWEEP_LOW; offset <= SWEEP_HIGH; offset++) begin
        longint unsigned        access;
        longint unsigned        toggle;
        bit              [31:0] value;
        irq_write(32'h7F, 4'h1);
        env.wait_cycles(8);
        access = uart_tb_cycle() + 10;
        // All signed: the offset is negative on one side.
        toggle = longint'(access) - longint'(offset) - longint'(TB_SYNC_STAGES);
        fork
          begin
            env.wait_until(toggle);
            line_vif.cts_n = !line_vif.cts_n;
          end
          begin
            env.wait_until(access - 1);
            irq_write(32'(1 << IRQ_CTS_CHANGE), 4'h1);
          end
        join
        uart_tb_log::check_eq("W1C access phase cycle", access, env.apb.last_access_cycle);
        env.wait_cycles(4);
        env.reg_read(REG_IRQ_STATUS, value);
        uart_tb_log::check_eq($sformatf("CTS_CHANGE after a clear %0d cycles after the set", offset
                              ), offset <= 0, value[IRQ_CTS_CHANGE]);
      end
      // Without pstrb[0] a W1C write clears nothing.
      line_vif.cts_n = !line_vif.cts_n;
      env.wait_cycles(8);
      irq_write(32'h7F, 4'hE);
      env.wait_cycles(2);
      begin
        bit [31:0] value;
        env.reg_read(REG_IRQ_STATUS, value);
        uart_tb_log::check_eq("CTS_CHANGE after a W1C without pstrb[0]", 1, value[IRQ_CTS_CHANGE]);
      end
    endtask

    // RX_THRESH and RTS_THRESH: a merged value of 0 stores 1.
    task automatic test_zero_clamps();
      bit [31:0] value;
      bit [11:0] regs  [2] = '{REG_RX_THRESH, REG_RTS_THRESH};
      foreach (regs[index]) begin
        env.reg_write(regs[index], 32'h0000_0005);
        env.reg_write(regs[index], 32'h0000_0000);
        env.reg_read(regs[index], value);
        uart_tb_log::check_eq($sformatf("register 0x%03h after a write of 0", regs[index]), 1,
                              value);
        env.reg_check(regs[index], "after a write of 0");
        // Only byte 0 written: bit 8 kept (0), the low byte 0, so 1 again.
        env.reg_write(regs[index], 32'h0000_0007);
        env.reg_write(regs[index], 32'h0000_0100, 4'h1);
        env.reg_read(regs[index], value);
        uart_tb_log::check_eq($sformatf("register 0x%03h after a byte-0 write of 0", regs[index]),
                              1, value);
        env.reg_check(regs[index], "after a byte-0 write of 0");
      end
    endtask

    // APB inputs other than psel are don't-care outside a transfer: data and
    // strobes held on an idle bus through a reset and after it write nothing.
    task automatic test_reset_idle_bus();
      apb_request_t request;
      request              = '0;
      request.pwrite       = 1'b1;
      request.pwdata       = '1;
      request.pstrb        = '1;
      request.paddr        = REG_IRQ_ENABLE;
      env.apb.vif.request  = request;
      line_vif.reset_drive = 1'b0;
      env.wait_cycles(RESET_CYCLES);
      env.model.reset();
      line_vif.reset_drive = 1'b1;
      env.wait_cycles(8);
      env.apb.idle();
      foreach (KNOWN_REGS[index])
        env.reg_check(KNOWN_REGS[index], "after a reset with a busy idle bus");
    endtask

    // The TX FIFO pop at tick T (the first tick in a cycle >= A + 1 after a
    // TX_DATA write in access phase A): a LEVEL read whose setup phase is T
    // still counts the character, one in T + 1 does not; the character on
    // the line keeps TX_EMPTY at 0 with TX_BUSY at 1.
    task automatic test_tx_pop_cycle();
      // A fractional divisor (DIV_INT 25, DIV_FRAC 11): the tick times
      // follow the accumulator's carries.
      localparam bit [19:0] DIV = 20'h19B;
      bit              [31:0] value;
      longint unsigned        pop;
      for (int late = 0; late < 2; late++) begin
        env.configure(FORMAT_8N1, DIV, 32'h2);
        env.wait_cycles(DIV + 20'($urandom_range(3 * int'(DIV))));
        env.send_tx(8'h5A + 8'(late));
        pop = env.model.tick_cycle(env.model.first_tick_at(env.apb.last_access_cycle + 1));
        uart_tb_log::check(pop >= uart_tb_cycle(), "pop tick not behind the LEVEL read", pop,
                           uart_tb_cycle());
        env.wait_until(pop + late);
        env.reg_read(REG_LEVEL, value);
        uart_tb_log::check_eq($sformatf("TX_LEVEL read with setup phase at pop + %0d", late), !late,
                              value[24:16]);
        env.wait_until(pop + 4);
        env.status(value);
        uart_tb_log::check_eq("TX_EMPTY with a character on the line", 0, value[ST_TX_EMPTY]);
        uart_tb_log::check_eq("TX_BUSY with a character on the line", 1, value[ST_TX_BUSY]);
        env.reg_read(REG_IRQ_STATUS, value);
        uart_tb_log::check_eq("IRQ_STATUS TX_EMPTY with a character on the line", 0,
                              value[IRQ_TX_EMPTY]);
        env.wait_tx_idle();
        env.status(value);
        uart_tb_log::check_eq("TX_EMPTY once the character is sent", 1, value[ST_TX_EMPTY]);
      end
      env.reg_write(REG_CTRL, 32'h0);
      env.model.tx_expected.delete();
      env.model.tx_fifo_level = 0;
    endtask

    // TX_EN cleared with a character on the line: TX_BUSY stays 1 until it
    // ends, and FORMAT, BAUD and AUTOBAUD are refused until then.
    task automatic test_refused_while_tx_busy();
      localparam bit [19:0] DIV = 20'h190;
      bit [31:0] value;
      env.configure(FORMAT_8N1, DIV, 32'h2);
      env.send_tx(8'hA5);
      env.wait_cycles(3 * DIV);
      env.reg_write(REG_CTRL, 32'h0);
      env.status(value);
      uart_tb_log::check_eq("TX_BUSY after TX_EN = 0 mid-character", 1, value[ST_TX_BUSY]);
      env.apb.write_refused(REG_FORMAT, 32'h0000_0002);
      env.apb.write_refused(REG_BAUD, 32'h0000_0200);
      env.apb.write_refused(REG_CMD, 32'(1 << CMD_AUTOBAUD));
      env.status(value);
      uart_tb_log::check_eq("TX_BUSY after the refusals", 1, value[ST_TX_BUSY]);
      uart_tb_log::check_eq("AB_BUSY after a refused AUTOBAUD", 0, value[ST_AB_BUSY]);
      env.reg_check(REG_FORMAT, "FORMAT after a refused write while TX_BUSY");
      env.reg_check(REG_BAUD, "BAUD after a refused write while TX_BUSY");
      env.wait_tx_idle();
      env.reg_write(REG_FORMAT, 32'h0000_0002);
      env.reg_check(REG_FORMAT, "FORMAT written once TX_BUSY = 0");
      env.model.tx_expected.delete();
      env.model.tx_fifo_level = 0;
    endtask

    // RX_EN cleared in access phase A with a character in its stop bit: the
    // character is pushed only when its stop bit's sample point t came while
    // RX_EN was 1 (t <= A); enabled again on an idle line, the receiver
    // pushes nothing more. Swept over A around t at 4 cycles a tick.
    task automatic test_rx_disable_in_stop_bit();
      localparam bit [19:0] DIV = 20'h40;
      for (int offset = -12; offset <= 2; offset++) begin
        longint unsigned        start;
        longint unsigned        stop_sample;
        longint unsigned        access;
        bit              [31:0] value;
        env.configure(FORMAT_8N1, DIV, 32'(1 << CTRL_RX_EN));
        env.remote.tx_format = FORMAT_8N1;
        env.remote.tx_baud = TB_CLK_HZ / real'(DIV);
        env.remote.tx_offset = 0.0;
        env.remote.tx_jitter_bits = 0.0;
        start = uart_tb_cycle() + 4 * DIV;
        // The detection tick is the first tick that sees the synchronized
        // start bit; the stop bit (frame bit 9) is sampled at its phase 8.
        stop_sample =
          env.model.tick_cycle(env.model.first_tick_at(start + TB_SYNC_STAGES) + 16 * 9 + 8);
        access = longint'(stop_sample) + longint'(offset);
        env.wait_until(start - 1);
        void'(env.send(8'h3C, uart_remote::no_faults(), 1'b0, 1'b1));
        env.wait_until(access - 1);
        env.reg_write(REG_CTRL, 32'h0);
        uart_tb_log::check_eq("RX_EN = 0 access phase cycle", access, env.apb.last_access_cycle);
        env.wait_cycles(3 * DIV);
        env.reg_write(REG_CTRL, 32'(1 << CTRL_RX_EN));
        env.wait_cycles(3 * DIV);
        env.reg_read(REG_LEVEL, value);
        uart_tb_log::check_eq($sformatf(
                              "RX_LEVEL, RX_EN cleared %0d cycles after the stop sample", offset),
                              offset >= 0, value[8:0]);
        env.reg_write(REG_CMD, 32'(1 << CMD_RX_FLUSH));
      end
      env.reg_write(REG_CTRL, 32'h0);
    endtask

    task automatic run();
      env.align();
      env.apb.idle();
      line_vif.reset_drive = 1'b0;
      env.wait_cycles(RESET_CYCLES);
      env.model.reset();
      line_vif.reset_drive = 1'b1;
      env.wait_cycles(2);
      test_cts_timing();
      test_w1c_with_set();
      test_zero_clamps();
      test_reset_idle_bus();
      test_tx_pop_cycle();
      test_refused_while_tx_busy();
      test_rx_disable_in_stop_bit();
      env.wait_cycles(20);
      if (uart_tb_log::errors == 0 && uart_tb_log::checks > 0) begin
        $display("TEST PASSED: corners, %0d checks", uart_tb_log::checks);
      end else begin
        $display("TEST FAILED: corners, %0d errors in %0d checks", uart_tb_log::errors,
                 uart_tb_log::checks);
      end
    endtask
  endclass
endpackage

module tb_uart_corners
  import uart_tb_params_pkg::*;
  import tb_uart_corners_pkg::*;
;
  timeunit 1ps; timeprecision 1ps;

  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  logic pclk = 1'b0;

  // pclk rises half a period after time 0, as the environment expects.
  always #(TB_CYCLE_PS / 2) pclk = !pclk;

  uart_apb_if apb_if (.pclk(pclk));
  uart_line_if line_if (.pclk(pclk));

  uart #(
    .CLK_MHZ       (TB_CLK_MHZ),
    .RX_FIFO_DEPTH (TB_RX_FIFO_DEPTH),
    .TX_FIFO_DEPTH (TB_TX_FIFO_DEPTH),
    .SYNC_STAGES   (TB_SYNC_STAGES),
    .APB_ADDR_WIDTH(TB_APB_ADDR_WIDTH)
  ) u_dut (
    .pclk        (pclk),
    .presetn     (line_if.presetn),
    .psel        (apb_if.psel),
    .penable     (apb_if.penable),
    .pwrite      (apb_if.pwrite),
    .paddr       (apb_if.paddr),
    .pwdata      (apb_if.pwdata),
    .pstrb       (apb_if.pstrb),
    .pprot       (apb_if.pprot),
    .prdata      (apb_if.prdata),
    .pready      (apb_if.pready),
    .pslverr     (apb_if.pslverr),
    .uart_rxd_i  (line_if.rxd),
    .uart_cts_n_i(line_if.cts_n),
    .uart_txd_o  (line_if.txd),
    .uart_rts_n_o(line_if.rts_n),
    .irq_o       (line_if.irq),
    .dma_rx_req_o(line_if.dma_rx_req),
    .dma_tx_req_o(line_if.dma_tx_req)
  );

  initial begin
    #(TB_CYCLE_PS * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog: cycle limit %0d reached at %0t", WATCHDOG_CYCLES, $time);
    $fatal(1, "watchdog");
  end

  initial begin
    corner_tests tests;
    tests = new(apb_if, line_if);
    tests.run();
    $finish;
  end
endmodule
