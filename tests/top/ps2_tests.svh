// Tests of the top level, selected by +test=<name>: directed sequences of the
// reference article, every bad-input outcome, FIFO and register behaviour,
// reconfiguration corner cases, and random frames with glitches and commits.
`ifndef PS2_TESTS_SVH
`define PS2_TESTS_SVH

class ps2_tests;
  localparam string TRACE_FILE = "build/tests/top/sigrok_lines.vcd";
  localparam string EXPECTED_FILE = "build/tests/top/sigrok_expected.txt";
  localparam int unsigned RESET_CYCLES = 20;
  // Scan codes of the reference article's sequences (section 6).
  localparam bit [7:0] KEY_A = 8'h1C;

  ps2_env             env;
  virtual ps2_apb_if  apb_vif;
  virtual ps2_line_if line_vif;
  string              test_name;
  bit                 random_stop;

  function new(virtual ps2_apb_if apb_vif, virtual ps2_line_if line_vif);
    this.apb_vif  = apb_vif;
    this.line_vif = line_vif;
    env           = new(apb_vif, line_vif);
  endfunction

  // ------------------------------------------------------------------ helpers

  task automatic apply_reset();
    line_vif.drive.presetn = 1'b0;
    env.wait_cycles(RESET_CYCLES);
    env.model.reset();
    env.reset_copies();
    line_vif.drive.presetn = 1'b1;
    env.wait_cycles(4);
  endtask

  // Every register at its reset value; outputs released.
  task automatic check_reset_values(string where, bit line_idle = 1'b1);
    bit [31:0] value;
    env.apb.read(REG_ID, value);
    ps2_tb_log::check_eq({where, ": ID"}, ID_VALUE, value);
    env.apb.read(REG_PARAM0, value);
    ps2_tb_log::check_eq({where, ": PARAM0"}, {16'(TB_FIFO_DEPTH), 16'(TB_CLK_MHZ)}, value);
    env.apb.read(REG_PARAM1, value);
    ps2_tb_log::check_eq({where, ": PARAM1"}, {
                         16'(TB_INHIBIT_US), 4'h0, 4'(TB_SYNC_STAGES), 8'(TB_GLITCH_MAX)}, value);
    env.apb.read(REG_CONFIG, value);
    ps2_tb_log::check_eq({where, ": CONFIG"}, ps2_env::config_word(ps2_env::reset_config()), value);
    env.apb.read(REG_ACTIVE, value);
    ps2_tb_log::check_eq({where, ": ACTIVE"}, ps2_env::config_word(ps2_env::reset_config()), value);
    env.apb.read(REG_IRQ_STATUS, value);
    ps2_tb_log::check_eq({where, ": IRQ_STATUS"}, 0, value);
    env.apb.read(REG_IRQ_ENABLE, value);
    ps2_tb_log::check_eq({where, ": IRQ_ENABLE"}, 0, value);
    env.apb.read(REG_IRQ_LEVEL, value);
    ps2_tb_log::check_eq({where, ": IRQ_LEVEL"}, 1, value);
    env.apb.read(REG_DATA, value);
    ps2_tb_log::check_eq({where, ": DATA"}, 0, value);
    ps2_tb_log::check_eq({where, ": irq_o"}, 0, apb_vif.irq);
    ps2_tb_log::check_eq({where, ": ps2_clk_oe_o"}, 0, line_vif.clk_oe);
    ps2_tb_log::check_eq({where, ": ps2_data_oe_o"}, 0, line_vif.data_oe);
    env.check_status_quiet(where, line_idle);
  endtask

  task automatic enable(int unsigned glitch_len = TB_GLITCH_MAX, bit suppress = 1'b0,
                        bit [1:0] parity = 2'd0, int unsigned timeout_us = TB_TIMEOUT_US);
    env.configure(ps2_env::make_config(1'b1, parity, suppress, 1'b0, glitch_len, timeout_us));
  endtask

  task automatic expect_irq_status(string what, int unsigned bit_index, bit expected);
    bit [31:0] value;
    env.apb.read(REG_IRQ_STATUS, value);
    ps2_tb_log::check_eq({"IRQ_STATUS: ", what}, expected, value[bit_index]);
  endtask

  // ------------------------------------------------------------------ directed

  // Z X O P E N, then INSERT .. PAGE DOWN, make and break (reference article,
  // section 6), with the line trace decoded by sigrok-cli.
  task automatic test_reference();
    bit [7:0] plain_keys   [6] = '{8'h1A, 8'h35, 8'h44, 8'h4D, 8'h24, 8'h31};
    bit [7:0] extended_keys[6] = '{8'h70, 8'h6C, 8'h7D, 8'h71, 8'h69, 8'h7A};
    int       fd;
    int       rc;
    enable();
    void'($system("mkdir -p build/tests/top"));
    env.wait_us(100);
    line_vif.trace_enable = 1'b1;
    foreach (plain_keys[i]) begin
      env.device.key_event(plain_keys[i]);
    end
    foreach (extended_keys[i]) begin
      env.device.key_event(extended_keys[i], 1'b1);
    end
    env.wait_us(200);
    line_vif.trace_enable = 1'b0;
    env.settle();
    env.check_status_quiet("after the reference sequences");
    ps2_tb_log::check_eq("bytes fully clocked in the trace window", 6 * 3 + 6 * 5,
                         env.device.traced_bytes.size());
    fd = $fopen(EXPECTED_FILE, "w");
    if (fd == 0) begin
      ps2_tb_log::error({"cannot write ", EXPECTED_FILE});
      return;
    end
    foreach (env.device.traced_bytes[i]) begin
      $fwrite(fd, "%02X\n", env.device.traced_bytes[i]);
    end
    $fclose(fd);
    env.wait_cycles(4);
    rc = $system({"tests/top/sigrok_check.sh ", TRACE_FILE, " ", EXPECTED_FILE});
    ps2_tb_log::check_eq("sigrok_check.sh exit status", 0, rc);
  endtask

  // Typematic repeats of A, suppression off then on; interleaved keys; a
  // break clears the record; response bytes are never dropped.
  task automatic test_typematic();
    enable();
    repeat (4) env.device.press(KEY_A);
    env.device.release_key(KEY_A);
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, TB_GLITCH_MAX, TB_TIMEOUT_US));
    repeat (4) env.device.press(KEY_A);
    env.device.release_key(KEY_A);
    env.device.press(KEY_A);
    env.device.press(8'h1B);
    env.device.press(KEY_A);
    env.device.press(KEY_A);
    env.device.send_frame(8'hFA);
    env.device.send_frame(8'hFA);
    env.device.press(KEY_A);
    repeat (3) env.device.press(8'h75, 1'b1);
    env.device.press(8'h75);
    env.device.release_key(8'h75, 1'b1);
    env.device.press(8'h75, 1'b1);
    env.settle();
    env.check_status_quiet("after the typematic sequences");
  endtask

  // Prefix orders, repeated prefixes, the Pause sequence and raw mode.
  task automatic test_prefix();
    bit [7:0] pause_keys[8] = '{8'hE1, 8'h14, 8'h77, 8'hE1, 8'hF0, 8'h14, 8'hF0, 8'h77};
    enable();
    env.device.send_frame(8'hF0);
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'h69);
    env.device.release_key(8'h69, 1'b1);
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'h70);
    env.device.send_frame(8'hF0);
    env.device.send_frame(8'hF0);
    env.device.send_frame(8'h1C);
    foreach (pause_keys[i]) begin
      env.device.send_frame(pause_keys[i]);
    end
    env.device.send_frame(8'hE0);
    // A commit between a prefix and its code keeps the parser state.
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, 8'd40, TB_TIMEOUT_US));
    env.device.send_frame(8'h69);
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b1, 8'd40, TB_TIMEOUT_US));
    env.device.release_key(8'h69, 1'b1);
    env.device.send_frame(8'hAA);
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, 8'd40, TB_TIMEOUT_US));
    env.device.release_key(8'h69, 1'b1);
    env.settle();
    env.check_status_quiet("after the prefix sequences");
  endtask

  // Every bad-input outcome of the specification's table, with the prefix
  // state cleared after each error.
  task automatic test_bad_input();
    bit [31:0] value;
    enable(.glitch_len(8'd30));
    env.apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    // Parity wrong in the odd sense, alone and between a prefix and a code.
    env.device.send_frame(8'h1A, .parity_fault(1'b1));
    env.settle();
    expect_irq_status("ERROR after a parity error", IRQ_ERROR, 1'b1);
    ps2_tb_log::check_eq("irq_o with ERROR enabled", 1, apb_vif.irq);
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    expect_irq_status("ERROR after its W1C", IRQ_ERROR, 1'b0);
    env.wait_cycles(2);
    ps2_tb_log::check_eq("irq_o after the W1C", 0, apb_vif.irq);
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'h70, .parity_fault(1'b1));
    env.device.send_frame(8'h70);
    // Stop bit 0 after a break prefix.
    env.device.send_frame(8'hF0);
    env.device.send_frame(8'h1C, .stop_bit(1'b0));
    env.device.send_frame(8'h1C);
    // Both faults: stop is checked first.
    env.device.send_frame(8'h22, .parity_fault(1'b1), .stop_bit(1'b0));
    // Start bit read as 1 after an extended prefix.
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'h69, .start_bit(1'b1));
    env.device.send_frame(8'h69);
    // A frame that stalls past the timeout, after both prefixes.
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'hF0);
    env.device.send_frame(8'h6B, .stall_after(5));
    env.device.send_frame(8'h69);
    ps2_tb_log::check_eq("timeouts injected", 1, env.device.timeouts);
    // Suppression: an error clears the last make.
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd30, TB_TIMEOUT_US));
    env.device.press(KEY_A);
    env.device.send_frame(8'h33, .parity_fault(1'b1));
    env.device.press(KEY_A);
    env.device.press(KEY_A);
    // Even sense: good even frames pass, odd parity is an error.
    env.configure(ps2_env::make_config(1'b1, 2'd1, 1'b0, 1'b0, 8'd30, TB_TIMEOUT_US));
    env.device.parity_even = 1'b1;
    env.device.send_frame(8'h2B);
    env.device.send_frame(8'h2B, .parity_fault(1'b1));
    env.device.send_frame(8'hE0);
    env.device.send_frame(8'h4A, .parity_fault(1'b1));
    env.device.send_frame(8'h4A);
    // Ignore: any parity bit is good.
    env.configure(ps2_env::make_config(1'b1, 2'd2, 1'b0, 1'b0, 8'd30, TB_TIMEOUT_US));
    env.device.send_frame(8'h2B);
    env.device.send_frame(8'h2C, .parity_fault(1'b1));
    env.device.parity_even = 1'b0;
    env.device.send_frame(8'h2D);
    env.device.send_frame(8'h2E, .parity_fault(1'b1));
    // A write of 3 stores odd.
    env.configure(ps2_env::make_config(1'b1, 2'd3, 1'b0, 1'b0, 8'd30, TB_TIMEOUT_US));
    env.device.send_frame(8'h2B);
    env.device.send_frame(8'h2C, .parity_fault(1'b1));
    env.settle();
    env.check_status_quiet("after the bad-input sequences");
    ps2_tb_log::check_eq("start errors injected", 1, env.device.start_errors);
    expect_irq_status("ERROR after the error events", IRQ_ERROR, env.model.error_events > 0);
  endtask

  // FIFO overflow, FULL, LEVEL, sticky OVERFLOW and its interrupt, a commit
  // with the FIFO full, the level interrupt, DATA on empty, FLUSH.
  task automatic test_fifo();
    bit [31:0] value;
    enable(.glitch_len(8'd12));
    env.glitch.enabled = 1'b1;
    env.glitch.limit_to(12);
    // DATA on an empty FIFO: VALID 0, nothing popped, no error.
    env.reader.pause();
    env.apb.read(REG_DATA, value);
    env.scoreboard.data_read(value);
    ps2_tb_log::check_eq("DATA read when empty", 0, value);
    expect_irq_status("ERROR after an empty DATA read", IRQ_ERROR, 1'b0);
    env.apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_OVERFLOW);
    for (int i = 0; i < TB_FIFO_DEPTH + 3; i++) begin
      env.device.send_frame(8'h10 + i);
    end
    env.wait_us(100);
    ps2_tb_log::check_eq("model drops with the reader stopped", 3, env.model.drops);
    env.check_status_quiet("FIFO full");
    expect_irq_status("OVERFLOW after drops", IRQ_OVERFLOW, 1'b1);
    ps2_tb_log::check_eq("irq_o with OVERFLOW enabled", 1, apb_vif.irq);
    // A commit with the FIFO full completes and keeps the queued events.
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd20, TB_TIMEOUT_US));
    env.glitch.limit_to(12);
    env.check_status_quiet("FIFO full after a commit");
    env.device.send_frame(8'h40);
    env.wait_us(50);
    ps2_tb_log::check_eq("model drops after one more event", 4, env.model.drops);
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_OVERFLOW);
    expect_irq_status("OVERFLOW after its W1C", IRQ_OVERFLOW, 1'b0);
    env.wait_cycles(2);
    ps2_tb_log::check_eq("irq_o after the OVERFLOW W1C", 0, apb_vif.irq);
    env.model.overflow_seen = 1'b0;
    env.reader.resume();
    env.settle();
    env.check_status_quiet("FIFO drained");
    // Level interrupt at a threshold of 4, and the IRQ_LEVEL clamps.
    env.apb.write(REG_IRQ_LEVEL, 32'd0);
    env.apb.read(REG_IRQ_LEVEL, value);
    ps2_tb_log::check_eq("IRQ_LEVEL after a write of 0", 1, value);
    env.apb.write(REG_IRQ_LEVEL, 32'd300);
    env.apb.read(REG_IRQ_LEVEL, value);
    ps2_tb_log::check_eq("IRQ_LEVEL after a write above FIFO_DEPTH", TB_FIFO_DEPTH, value);
    env.apb.write(REG_IRQ_LEVEL, 32'd4);
    env.apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_FIFO_LEVEL);
    env.reader.pause();
    for (int i = 0; i < 4; i++) begin
      env.device.send_frame(8'h50 + i);
      env.wait_us(30);
      expect_irq_status($sformatf("FIFO_LEVEL at level %0d", i + 1), IRQ_FIFO_LEVEL, i + 1 >= 4);
      ps2_tb_log::check_eq($sformatf("irq_o at level %0d", i + 1), i + 1 >= 4, apb_vif.irq);
    end
    // FLUSH empties the FIFO; the next DATA read is VALID 0.
    env.flush();
    env.check_status_quiet("after FLUSH");
    expect_irq_status("FIFO_LEVEL after FLUSH", IRQ_FIFO_LEVEL, 1'b0);
    env.apb.read(REG_DATA, value);
    env.scoreboard.data_read(value);
    ps2_tb_log::check_eq("DATA read after FLUSH", 0, value);
    env.reader.resume();
    env.device.key_event(8'h1A);
    env.settle();
    env.check_status_quiet("after the FIFO sequences");
  endtask

  // Commit at idle: ACTIVE keeps the old set during the hold, STATUS shows
  // the hold, a COMMIT during the hold joins it; register map edge cases.
  task automatic test_commit_idle();
    bit              [31:0] value;
    bit                     slverr;
    longint unsigned        setup_cycle;
    int unsigned            rises_before;
    ps2_config_t            old_active;
    bit              [11:0] offsets      [5] = '{12'h00C, 12'h034, 12'h040, 12'h100, 12'hFFC};
    // Unmapped offsets answer PSLVERR and read 0; writes there change nothing.
    foreach (offsets[i]) begin
      env.apb.transfer(1'b0, offsets[i], 32'h0, 4'h0, value, slverr, setup_cycle);
      ps2_tb_log::check_eq($sformatf("PSLVERR of a read at 0x%03h", offsets[i]), 1, slverr);
      ps2_tb_log::check_eq($sformatf("read data at 0x%03h", offsets[i]), 0, value);
      env.apb.transfer(1'b1, offsets[i], 32'hFFFF_FFFF, 4'hF, value, slverr, setup_cycle);
      ps2_tb_log::check_eq($sformatf("PSLVERR of a write at 0x%03h", offsets[i]), 1, slverr);
    end
    // Writes to read-only registers are accepted and ignored; CMD and TX_DATA read 0.
    env.apb.write(REG_ID, 32'h0);
    env.apb.write(REG_ACTIVE, 32'hFFFF_FFFF);
    env.apb.write(REG_STATUS, 32'hFFFF_FFFF);
    env.apb.write(REG_DATA, 32'hFFFF_FFFF);
    env.apb.read(REG_CMD, value);
    ps2_tb_log::check_eq("CMD reads 0", 0, value);
    env.apb.read(REG_TX_DATA, value);
    ps2_tb_log::check_eq("TX_DATA reads 0", 0, value);
    check_reset_values("after writes to read-only and unmapped offsets");
    // CONFIG clamps and byte strobes.
    env.write_config(32'hFFFF_FFFF);
    env.write_config(32'h0000_0006);
    env.write_config(32'h0000_0000, 4'b1100);
    env.write_config(32'h0001_0000, 4'b0100);
    env.write_config(32'h0000_2000, 4'b0010);
    env.write_config(32'h0000_0019, 4'b0001);
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, 8'd100, 16'd1500)));
    // Commit at idle, watched during the hold.
    old_active   = env.active;
    rises_before = line_vif.oe_rise_count;
    env.commit(1'b0);
    do begin
      env.apb.read(REG_STATUS, value);
    end while (!value[ST_INHIBIT]);
    // The filtered level follows the held pin after the synchronizer and filter.
    env.wait_cycles(TB_SYNC_STAGES + old_active.glitch_len + 8);
    env.apb.read(REG_STATUS, value);
    ps2_tb_log::check_eq("STATUS.INHIBIT during the hold", 1, value[ST_INHIBIT]);
    ps2_tb_log::check_eq("STATUS.COMMIT_BUSY during the hold", 1, value[ST_COMMIT_BUSY]);
    ps2_tb_log::check_eq("STATUS.CLK_LEVEL during the hold", 0, value[ST_CLK_LEVEL]);
    ps2_tb_log::check_eq("ps2_clk_oe_o during the hold", 1, line_vif.clk_oe);
    env.apb.read(REG_ACTIVE, value);
    ps2_tb_log::check_eq("ACTIVE during the hold", ps2_env::config_word(old_active), value);
    // A COMMIT during the hold joins it; the swap takes the newest shadow.
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd64, 16'd1200)));
    env.commit(1'b0);
    env.wait_release(env.releases_seen);
    env.wait_us(20);
    ps2_tb_log::check_eq("holds for two joined COMMITs", rises_before + 1, line_vif.oe_rise_count);
    env.check_status_quiet("after the commit at idle");
    env.device.key_event(KEY_A);
    env.device.press(KEY_A);
    env.device.press(KEY_A);
    env.settle();
  endtask

  // Commit written mid-frame: waits for the frame boundary, cuts nothing.
  task automatic test_commit_boundary();
    int unsigned     aborts_before;
    longint unsigned hold_after_stop;
    enable(.glitch_len(8'd50));
    env.device.send_frame(8'h1C);
    aborts_before = env.device.aborts;
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd50, TB_TIMEOUT_US)));
    fork
      env.device.send_frame(8'h1C);
      begin
        while (env.device.pulse_now < 4) begin
          env.wait_cycles(100);
        end
        env.commit(1'b1);
      end
    join
    hold_after_stop = line_vif.oe_rise_cycle - env.device.last_stop_rise_cycle;
    ps2_tb_log::check(hold_after_stop >= 69 * TB_CLK_MHZ && hold_after_stop <= 72 * TB_CLK_MHZ,
                      "boundary hold: cycles from the stop bit's rising edge", 70 * TB_CLK_MHZ,
                      hold_after_stop);
    ps2_tb_log::check_eq("bytes resent by the boundary commit", aborts_before, env.device.aborts);
    env.device.press(8'h1C);
    env.device.press(8'h1C);
    env.device.release_key(8'h1C);
    env.device.press(8'h1C);
    // A commit mid-frame with frames streaming behind it.
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd2, 1'b0, 1'b0, 8'd50, TB_TIMEOUT_US)));
    fork
      begin
        env.device.key_event(8'h2A);
        env.device.key_event(8'h71, 1'b1);
      end
      begin
        while (env.device.pulse_now < 7) begin
          env.wait_cycles(100);
        end
        env.commit(1'b1);
      end
    join
    env.device.send_frame(8'h2B, .parity_fault(1'b1));
    env.settle();
    env.check_status_quiet("after the boundary commits");
  endtask

  // Forced commit: a first commit sets a short ACTIVE timeout; a COMMIT
  // written just after a start edge is forced mid-frame, before the frame
  // could time out; the device resends the cut byte under the new settings.
  task automatic test_commit_forced();
    localparam int unsigned SHORT_TIMEOUT_US = 400;
    int unsigned     aborts_before;
    int unsigned     starts_before;
    longint unsigned hold_after_start;
    longint unsigned start_cycle;
    enable(.glitch_len(8'd16), .timeout_us(SHORT_TIMEOUT_US));
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd16, TB_TIMEOUT_US)));
    aborts_before = env.device.aborts;
    starts_before = env.device.start_falls;
    fork
      env.device.send_frame(8'h1C);
      begin
        while (env.device.start_falls == starts_before) begin
          env.wait_cycles(8);
        end
        start_cycle = env.device.last_start_fall_cycle;
        env.wait_cycles(TB_SYNC_STAGES + 16 + 40);
        env.commit(1'b1);
      end
    join
    hold_after_start = line_vif.oe_rise_cycle - start_cycle;
    ps2_tb_log::check(
      hold_after_start > 300 * TB_CLK_MHZ && hold_after_start < SHORT_TIMEOUT_US * TB_CLK_MHZ,
      "forced hold: cycles after the start edge (mid-frame)", (SHORT_TIMEOUT_US - 1) * TB_CLK_MHZ,
      hold_after_start);
    ps2_tb_log::check_eq("bytes resent after the forced commit", aborts_before + 1,
                         env.device.aborts);
    env.device.press(8'h1C);
    env.device.press(8'h1C);
    env.device.release_key(8'h1C);
    env.device.key_event(8'h7A, 1'b1);
    env.settle();
    env.check_status_quiet("after the forced commit");
  endtask

  // Filter length changes at byte boundaries while a burst streams, with
  // glitches kept below the smaller of the old and new lengths.
  task automatic test_glitch_change();
    int unsigned lengths[6] = '{200, 20, 255, 3, 100, 2};
    enable(.glitch_len(lengths[0]));
    env.glitch.enabled     = 1'b1;
    env.glitch.edge_chance = 160;
    env.glitch.gap_max_us  = 20;
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          env.device.key_event(8'h15 + i, i % 2);
        end
      end
      begin
        for (int i = 1; i < 6; i++) begin
          int unsigned done_before;
          done_before = env.device.bytes_done;
          while (env.device.bytes_done < done_before + 5) begin
            env.wait_cycles(400);
          end
          env.write_config(ps2_env::config_word(
                           ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, lengths[i], TB_TIMEOUT_US)
                           ));
          env.commit(1'b1);
        end
      end
    join
    env.settle();
    env.check_status_quiet("after the glitch-length changes");
    ps2_tb_log::check(env.glitch.pulses > 100, "glitch pulses injected", 100, env.glitch.pulses);
  endtask

  // Reset while the device is mid-byte (and events queued): everything back
  // at reset values, the rest of the byte ignored, then a clean restart.
  task automatic test_reset_mid_byte();
    enable(.glitch_len(8'd40));
    env.reader.pause();
    env.device.key_event(8'h1A);
    fork
      env.device.send_frame(8'h35);
      begin
        while (env.device.pulse_now < 5) begin
          env.wait_cycles(100);
        end
        apply_reset();
        check_reset_values("after a reset mid-byte", 1'b0);
      end
    join
    env.reader.resume();
    env.device.send_frame(8'h44);
    enable(.glitch_len(8'd40));
    fork
      env.device.key_event(8'h4D);
      begin
        while (env.device.pulse_now < 8) begin
          env.wait_cycles(100);
        end
        env.reader.pause();
        apply_reset();
        check_reset_values("after a second reset mid-byte", 1'b0);
        env.reader.resume();
      end
    join
    enable(.glitch_len(8'd40));
    env.device.key_event(8'h24);
    env.settle();
    env.check_status_quiet("after the resets");
  endtask

  // From the random initial state straight after the first reset: register
  // reset values, then frames with glitches.
  task automatic test_random_init();
    enable(.glitch_len(8'd25));
    env.glitch.enabled = 1'b1;
    env.device.key_event(8'h1A);
    env.device.key_event(8'h6C, 1'b1);
    env.settle();
    env.check_status_quiet("after frames from the random initial state");
  endtask

  // ------------------------------------------------------------------ random

  function bit [7:0] random_code();
    bit [7:0] code;
    do begin
      code = $urandom_range(8'h83, 8'h01);
    end while (code == 8'hE0 || code == 8'hF0);
    return code;
  endfunction

  static function ps2_config_t random_config();
    int unsigned       pick;
    int unsigned       glitch_len;
    bit          [1:0] parity;
    pick = $urandom_range(99, 0);
    if (pick < 5) begin
      glitch_len = pick % 2;
    end else if (pick < 40) begin
      glitch_len = $urandom_range(16, 2);
    end else begin
      glitch_len = $urandom_range(TB_GLITCH_MAX, 17);
    end
    pick   = $urandom_range(9, 0);
    parity = (pick < 6) ? 2'd0 : (pick < 9) ? 2'd2 : 2'd3;
    return ps2_env::make_config(
      1'b1,
      parity,
      $urandom_range(
        1, 0
      ),
      $urandom_range(
        7, 0
      ) == 0,
      glitch_len,
      $urandom_range(
        3000, TB_TIMEOUT_US)
    );
  endfunction

  // Commits right after a byte's step-9 retest, so the boundary (70 us after
  // the stop bit's rising edge) comes before the next start edge: the
  // boundary path every time, no forced commit.
  task automatic random_commits();
    while (!random_stop) begin
      int unsigned done_before;
      done_before = env.device.bytes_done;
      while (env.device.bytes_done == done_before && !random_stop) begin
        env.wait_cycles(TB_CLK_MHZ);
      end
      if (random_stop || $urandom_range(59, 0) != 0) begin
        continue;
      end
      env.wait_cycles($urandom_range(10 * TB_CLK_MHZ, 0));
      env.write_config(ps2_env::config_word(random_config()));
      env.commit(1'b1);
    end
  endtask

  task automatic random_key_action();
    int unsigned       pick;
    bit          [7:0] code;
    bit                extended;
    pick     = $urandom_range(999, 0);
    code     = random_code();
    extended = $urandom_range(3, 0) == 0;
    if (pick < 350) begin
      env.device.key_event(code, extended);
    end else if (pick < 600) begin
      env.device.press(code, extended);
    end else if (pick < 800) begin
      env.device.release_key(code, extended);
    end else if (pick < 900) begin
      repeat ($urandom_range(4, 2)) env.device.press(code, extended);
    end else if (pick < 930) begin
      bit [7:0] responses[5] = '{8'hFA, 8'hAA, 8'hEE, 8'hFE, 8'h00};
      env.device.send_frame(responses[$urandom_range(4, 0)]);
    end else if (pick < 960) begin
      env.device.send_frame($urandom_range(255, 0), .parity_fault(1'b1));
    end else if (pick < 975) begin
      env.device.send_frame($urandom_range(255, 0), .stop_bit(1'b0));
    end else if (pick < 985) begin
      env.device.send_frame(random_code(), .start_bit(1'b1));
    end else begin
      env.device.send_frame($urandom_range(255, 0));
    end
    if ($urandom_range(19, 0) == 0) begin
      env.wait_us($urandom_range(400, 1));
    end
  endtask

  task automatic test_random(int unsigned frames);
    random_stop              = 1'b0;
    env.device.random_timing = 1'b1;
    enable(.glitch_len($urandom_range(TB_GLITCH_MAX, 8)));
    env.glitch.enabled = 1'b1;
    fork
      random_commits();
    join_none
    while (env.device.frames_received < frames) begin
      random_key_action();
    end
    random_stop = 1'b1;
    env.settle(200);
    env.check_status_quiet("after the random frames");
    ps2_tb_log::check(env.device.frames_received >= frames, "random frames received", frames,
                      env.device.frames_received);
  endtask

  // ------------------------------------------------------------------ run

  // The run's plusargs: +test=<name>, and +frames=<n> for the random test.
  static function string test_plusarg();
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "reference";
    end
    return name;
  endfunction

  static function int unsigned frames_plusarg();
    int unsigned frames;
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 100;
    end
    return frames;
  endfunction

  // Cycle limit of the run (the watchdog in tb_ps2_host): random runs scale
  // with their frames.
  static function longint unsigned watchdog_cycles();
    return (test_plusarg() == "random") ? longint'(frames_plusarg()) * 480_000 + 40_000_000 :
        64'd400_000_000;
  endfunction

  task automatic run();
    int unsigned frames;
    test_name = test_plusarg();
    frames    = frames_plusarg();
    env.align();
    env.apb.idle();
    line_vif.drive.presetn = 1'b0;
    env.wait_cycles(RESET_CYCLES);
    env.model.reset();
    line_vif.drive.presetn = 1'b1;
    env.wait_cycles(4);
    check_reset_values("after the first reset");
    env.start_threads();
    $display("test %s started", test_name);
    case (test_name)
      "reference":       test_reference();
      "typematic":       test_typematic();
      "prefix":          test_prefix();
      "bad_input":       test_bad_input();
      "fifo":            test_fifo();
      "commit_idle":     test_commit_idle();
      "commit_boundary": test_commit_boundary();
      "commit_forced":   test_commit_forced();
      "glitch_change":   test_glitch_change();
      "reset_mid_byte":  test_reset_mid_byte();
      "random_init":     test_random_init();
      "random":          test_random(frames);
      default:           ps2_tb_log::error({"unknown test ", test_name});
    endcase
    env.reader.pause();
    env.finish(test_name);
  endtask
endclass

`endif
