// Tests of the top level, selected by +test=<name>: directed sequences of the
// reference article, every bad-input outcome, FIFO and register behaviour,
// reconfiguration corner cases, keyboard and mouse bring-up with host
// commands, transmit corner cases and errors, the forced hold across the
// post-stop window, random frames with glitches, commits, transmits,
// timeouts, FLUSH and resets, and receive flow control with a slow reader.
`ifndef PS2_TESTS_SVH
`define PS2_TESTS_SVH

`include "ps2_flow_tests.svh"

class ps2_tests;
  localparam int unsigned RESET_CYCLES = 20;
  // Bring-up command lists (host bytes and the device's replies).
  localparam string KEYBOARD_CASES = "tests/cases/ps2_host/keyboard_bringup.txt";
  localparam string MOUSE_CASES = "tests/cases/ps2_host/mouse_bringup.txt";
  // Scan codes of the reference article's sequences (section 6).
  localparam bit [7:0] KEY_A = 8'h1C;

  ps2_env             env;
  // The same environment; it follows flow holds in the flow runs.
  ps2_flow_env        flow_env;
  virtual ps2_apb_if  apb_vif;
  virtual ps2_line_if line_vif;
  string              test_name;
  bit                 random_stop;
  int unsigned        resets_done;
  int unsigned        flushes_done;

  function new(virtual ps2_apb_if apb_vif, virtual ps2_line_if line_vif);
    this.apb_vif  = apb_vif;
    this.line_vif = line_vif;
    flow_env      = new(apb_vif, line_vif);
    env           = flow_env;
    resets_done   = 0;
    flushes_done  = 0;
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
    enable();
    void'($system({"mkdir -p ", tb_out_dir()}));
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
    sigrok_cross_check(env.device.traced_bytes);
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
    bit              [11:0] offsets      [5] = '{12'h00C, 12'h03C, 12'h040, 12'h100, 12'hFFC};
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
  // The forced hold is due on the W-th tick after the write, W = T -
  // GUARD_MAX_US - 2 (no stop edge, so no guard, in the middle of a frame).
  task automatic test_commit_forced();
    localparam int unsigned SHORT_TIMEOUT_US = 400;
    localparam int unsigned WAIT_LIMIT_TICKS = SHORT_TIMEOUT_US - GUARD_MAX_US - 2;
    localparam int unsigned WRITE_AFTER_START_MAX = TB_SYNC_STAGES + 16 + 40 + 64;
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
    // The clock OE rises two cycles after the deciding tick.
    ps2_tb_log::check(
      hold_after_start > longint'(WAIT_LIMIT_TICKS - 1) * TB_CLK_MHZ &&
      hold_after_start <= longint'(WAIT_LIMIT_TICKS) * TB_CLK_MHZ + WRITE_AFTER_START_MAX + 2,
      "forced hold: cycles after the start edge (mid-frame)",
      longint'(WAIT_LIMIT_TICKS) * TB_CLK_MHZ, hold_after_start);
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

  // ------------------------------------------------------------ host commands

  // A bring-up case file (tests/cases/ps2_host/): per line, host bytes, a colon, the
  // replies; '#' starts a comment. Bytes are hex.
  function automatic bit read_case_file(string file_name, ref bit [7:0] commands[$][$],
                                        ref bit [7:0] replies[$][$]);
    int    fd;
    string line;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      ps2_tb_log::error({"cannot read the case file ", file_name});
      return 1'b0;
    end
    while ($fgets(
      line, fd
    ) > 0) begin
      bit [7:0] command_bytes[$];
      bit [7:0] reply_bytes  [$];
      bit       after_colon;
      int       digits;
      bit [7:0] value;
      after_colon = 1'b0;
      digits      = 0;
      value       = 8'h00;
      for (int i = 0; i <= line.len(); i++) begin
        byte character;
        int  nibble;
        character = (i < line.len()) ? line.getc(i) : " ";
        if (character == "#") begin
          character = " ";
          i         = line.len();
        end
        nibble = -1;
        if (character >= "0" && character <= "9") nibble = character - "0";
        else if (character >= "a" && character <= "f") nibble = character - "a" + 10;
        else if (character >= "A" && character <= "F") nibble = character - "A" + 10;
        if (nibble >= 0) begin
          value = {value[3:0], 4'(nibble)};
          digits++;
          continue;
        end
        if (digits > 0) begin
          if (digits > 2) begin
            ps2_tb_log::error({"case file ", file_name, ": not a byte in: ", line});
          end
          if (after_colon) reply_bytes.push_back(value);
          else command_bytes.push_back(value);
          digits = 0;
          value  = 8'h00;
        end
        if (character == ":") begin
          after_colon = 1'b1;
        end
      end
      if (command_bytes.size() > 0) begin
        commands.push_back(command_bytes);
        replies.push_back(reply_bytes);
      end
    end
    $fclose(fd);
    ps2_tb_log::check(commands.size() > 0, {"commands in ", file_name}, 1, commands.size());
    return commands.size() > 0;
  endfunction

  // The host bytes of one command, each after the replies to the one before,
  // then the events read must be exactly the expected replies.
  task automatic command_with_replies(bit [7:0] command_bytes[$], bit [7:0] reply_bytes[$]);
    int unsigned seen_before;
    string       text;
    seen_before = env.scoreboard.seen_events.size();
    foreach (command_bytes[i]) begin
      env.send_byte(command_bytes[i]);
      env.settle_replies();
    end
    text = "";
    foreach (command_bytes[i]) text = {text, $sformatf(" %02h", command_bytes[i])};
    ps2_tb_log::check_eq({"replies to", text}, reply_bytes.size(),
                         env.scoreboard.seen_events.size() - seen_before);
    foreach (reply_bytes[i]) begin
      if (seen_before + i < env.scoreboard.seen_events.size()) begin
        ps2_tb_log::check_eq($sformatf("reply %0d to%s", i, text), {5'b0, reply_bytes[i]},
                             env.scoreboard.seen_events[seen_before+i]);
      end
    end
  endtask

  // Host bytes and device bytes in the order the line carried them: each
  // host byte sits before the device bytes traced after its write.
  function automatic void merged_trace(ref bit [7:0] bytes[$]);
    int unsigned host_index;
    host_index = 0;
    for (int i = 0; i <= env.device.traced_bytes.size(); i++) begin
      while (host_index < env.host_trace_position.size() &&
             env.host_trace_position[host_index] == i) begin
        bytes.push_back(env.host_trace_byte[host_index]);
        host_index++;
      end
      if (i < env.device.traced_bytes.size()) begin
        bytes.push_back(env.device.traced_bytes[i]);
      end
    end
  endfunction

  // Writes the expected bytes and runs the decoder on the run's trace.
  task automatic sigrok_cross_check(bit [7:0] bytes[$]);
    string expected_file;
    int    fd;
    int    rc;
    expected_file = {tb_out_dir(), "/", test_name, "_expected.txt"};
    fd            = $fopen(expected_file, "w");
    if (fd == 0) begin
      ps2_tb_log::error({"cannot write ", expected_file});
      return;
    end
    foreach (bytes[i]) begin
      $fwrite(fd, "%02X\n", bytes[i]);
    end
    $fclose(fd);
    env.wait_cycles(4);
    rc = $system({"tests/ps2_host/top/sigrok_check.sh ", tb_trace_file(), " ", expected_file});
    ps2_tb_log::check_eq("sigrok_check.sh exit status", 0, rc);
  endtask

  // Keyboard bring-up from the case file, then the reference article's
  // sequences; the line trace (host and device bytes) decoded by sigrok-cli.
  task automatic test_kbd_bringup();
    bit          [7:0] commands     [$]                                               [$];
    bit          [7:0] replies      [$]                                               [$];
    bit          [7:0] plain_keys   [6] = '{8'h1A, 8'h35, 8'h44, 8'h4D, 8'h24, 8'h31};
    bit          [7:0] extended_keys[6] = '{8'h70, 8'h6C, 8'h7D, 8'h71, 8'h69, 8'h7A};
    bit          [7:0] trace_bytes  [$];
    int unsigned       host_bytes;
    env.device.responder = new(PROFILE_KEYBOARD);
    enable();
    void'($system({"mkdir -p ", tb_out_dir()}));
    env.wait_us(100);
    line_vif.trace_enable = 1'b1;
    host_bytes            = 0;
    if (read_case_file(KEYBOARD_CASES, commands, replies)) begin
      foreach (commands[i]) begin
        command_with_replies(commands[i], replies[i]);
        host_bytes += commands[i].size();
      end
    end
    ps2_tb_log::check_eq("keyboard LEDs after the bring-up", 8'h00, env.device.responder.leds);
    ps2_tb_log::check_eq("keyboard typematic byte after the bring-up", 8'h20,
                         env.device.responder.typematic);
    foreach (plain_keys[i]) begin
      env.device.key_event(plain_keys[i]);
    end
    foreach (extended_keys[i]) begin
      env.device.key_event(extended_keys[i], 1'b1);
    end
    env.wait_us(200);
    line_vif.trace_enable = 1'b0;
    env.settle();
    env.check_status_quiet("after the keyboard bring-up");
    ps2_tb_log::check_eq("host bytes in the trace window", host_bytes, env.host_trace_byte.size());
    merged_trace(trace_bytes);
    sigrok_cross_check(trace_bytes);
  endtask

  // A movement packet as the mouse sends it (standard three-byte packet).
  static function void packet_bytes(int dx, int dy, bit [2:0] buttons, ref bit [7:0] bytes[$]);
    bit [7:0] dx_byte;
    bit [7:0] dy_byte;
    dx_byte = 8'(dx);
    dy_byte = 8'(dy);
    bytes.push_back({2'b00, dy < 0, dx < 0, 1'b1, buttons});
    bytes.push_back(dx_byte);
    bytes.push_back(dy_byte);
  endfunction

  // Mouse bring-up in raw mode from the case file, then movement packets.
  task automatic test_mouse_bringup();
    bit [7:0] commands[$][$];
    bit [7:0] replies [$][$];
    env.device.responder = new(PROFILE_MOUSE);
    env.configure(ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b1, 8'd20, TB_TIMEOUT_US));
    if (read_case_file(MOUSE_CASES, commands, replies)) begin
      foreach (commands[i]) begin
        command_with_replies(commands[i], replies[i]);
      end
    end
    ps2_tb_log::check_eq("mouse reporting after F4", 1, env.device.responder.reporting());
    for (int i = 0; i < 12; i++) begin
      bit          [7:0] expected    [$];
      int                dx;
      int                dy;
      bit          [2:0] buttons;
      int unsigned       seen_before;
      dx          = $urandom_range(255, 0) - 128;
      dy          = $urandom_range(255, 0) - 128;
      buttons     = 3'($urandom());
      seen_before = env.scoreboard.seen_events.size();
      packet_bytes(dx, dy, buttons, expected);
      env.device.send_packet(dx, dy, buttons);
      env.settle();
      ps2_tb_log::check_eq("raw events of a movement packet", 3,
                           env.scoreboard.seen_events.size() - seen_before);
      foreach (expected[j]) begin
        if (seen_before + j < env.scoreboard.seen_events.size()) begin
          ps2_tb_log::check_eq($sformatf("packet (%0d, %0d, %03b) byte %0d", dx, dy, buttons, j), {
                               5'b0, expected[j]}, env.scoreboard.seen_events[seen_before+j]);
        end
      end
    end
    env.check_status_quiet("after the mouse bring-up");
  endtask

  // TX_DATA written while a device frame arrives: the frame is received
  // whole (no resend), the hold waits for its boundary, then the transfer.
  task automatic test_tx_during_frame();
    env.device.responder = new(PROFILE_KEYBOARD);
    enable(.glitch_len(8'd30));
    for (int i = 0; i < 4; i++) begin
      int unsigned aborts_before;
      int unsigned holds_before;
      aborts_before = env.device.aborts;
      holds_before  = env.holds_seen;
      fork
        env.device.send_frame(8'h1C + i);
        begin
          while (env.device.pulse_now < 2 + 2 * i) begin
            env.wait_cycles(100);
          end
          env.send_byte(8'hEE);
        end
      join
      ps2_tb_log::check_eq("bytes resent by a transmit written mid-frame", aborts_before,
                           env.device.aborts);
      ps2_tb_log::check(
        line_vif.oe_rise_cycle >= env.device.last_stop_rise_cycle +
                          (LINE_QUIET_US - 1) * TB_CLK_MHZ,
        "transmit hold: after the frame's boundary (cycle)",
        env.device.last_stop_rise_cycle + (LINE_QUIET_US - 1) * TB_CLK_MHZ, line_vif.oe_rise_cycle);
      env.settle_replies();
    end
    env.check_status_quiet("after transmits during frames");
  endtask

  task automatic expect_status_busy(string where, bit commit_busy, bit tx_busy);
    bit [31:0] value;
    env.apb.read(REG_STATUS, value);
    ps2_tb_log::check_eq({where, ": STATUS.COMMIT_BUSY"}, commit_busy, value[ST_COMMIT_BUSY]);
    ps2_tb_log::check_eq({where, ": STATUS.TX_BUSY"}, tx_busy, value[ST_TX_BUSY]);
  endtask

  // COMMIT and TRANSMIT in both orders, a COMMIT joining while a transmit
  // waits, and a transmit queued behind a COMMIT that clears ENABLE.
  task automatic test_tx_commit_order();
    bit          accepted;
    int unsigned holds_before;
    int unsigned releases_before;
    env.device.responder = new(PROFILE_KEYBOARD);
    enable(.glitch_len(8'd20));
    // COMMIT, then TX_DATA while it waits: the transmit follows the release.
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd20, 16'd1500)));
    env.commit(1'b0);
    env.transmit(8'hF4, 1'b0, 4'hF, accepted);
    expect_status_busy("COMMIT then TRANSMIT queued", 1'b1, 1'b1);
    env.wait_transmit();
    env.settle_replies();
    ps2_tb_log::check_eq("ACTIVE.TIMEOUT_US after the commit before the transmit", 1500,
                         env.active.timeout_us);
    // TX_DATA, then a COMMIT while the transmit runs: the commit waits.
    env.transmit(8'hF3, 1'b0, 4'hF, accepted);
    env.wait_us(50);
    releases_before = env.releases_seen;
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, 8'd20, 16'd1100)));
    env.commit(1'b0);
    expect_status_busy("TRANSMIT then COMMIT queued", 1'b1, 1'b1);
    env.wait_transmit();
    env.settle_replies();
    env.wait_release(releases_before);
    ps2_tb_log::check_eq("ACTIVE.TIMEOUT_US after the commit behind the transmit", 1100,
                         env.active.timeout_us);
    env.send_byte(8'h20);
    env.settle_replies();
    // A COMMIT joining the pending one while a transmit waits behind it.
    holds_before = env.holds_seen;
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b1, 1'b0, 8'd20, 16'd1300)));
    env.commit(1'b0);
    env.transmit(8'hEE, 1'b0, 4'hF, accepted);
    env.wait_us(20);
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, 8'd20, 16'd1200)));
    env.commit(1'b0);
    expect_status_busy("COMMIT joined while a transmit waits", 1'b1, 1'b1);
    env.wait_transmit();
    env.settle_replies();
    ps2_tb_log::check_eq("holds for two joined COMMITs and a transmit", holds_before + 2,
                         env.holds_seen);
    ps2_tb_log::check_eq("ACTIVE.TIMEOUT_US after the joined COMMIT", 1200, env.active.timeout_us);
    // A transmit queued behind a COMMIT that clears ENABLE is still sent;
    // the reply is not queued (the receiver is off).
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b0, 2'd0, 1'b0, 1'b0, 8'd20, 16'd1200)));
    env.commit(1'b0);
    env.transmit(8'hF4, 1'b0, 4'hF, accepted);
    env.wait_transmit();
    env.settle_replies();
    enable(.glitch_len(8'd20));
    env.send_byte(8'hEE);
    env.settle_replies();
    env.check_status_quiet("after the COMMIT and TRANSMIT orders");
  endtask

  // TX_DATA refused: while a transmit waits or runs, while ENABLE is 0, and
  // ignored without a strobe on byte 0; nothing changes.
  task automatic test_tx_refused();
    bit                 accepted;
    bit          [31:0] value;
    int unsigned        transfers_before;
    int unsigned        releases_before;
    env.device.responder = new(PROFILE_KEYBOARD);
    // Disabled (after reset): PSLVERR, no hold, no transfer.
    env.transmit(8'hED, 1'b1, 4'hF, accepted);
    ps2_tb_log::check_eq("TX_DATA accepted while disabled", 0, accepted);
    env.wait_us(300);
    ps2_tb_log::check_eq("clock holds after a refused TX_DATA", 0, line_vif.oe_rise_count);
    env.check_status_quiet("after TX_DATA while disabled");
    enable(.glitch_len(8'd20));
    // No strobe on byte 0: no PSLVERR, nothing sent.
    transfers_before = env.device.host_transfers;
    env.transmit(8'hED, 1'b1, 4'b1110, accepted);
    ps2_tb_log::check_eq("TX_DATA accepted with pstrb[0] = 0", 0, accepted);
    env.wait_us(500);
    ps2_tb_log::check_eq("transfers after a TX_DATA write without pstrb[0]", transfers_before,
                         env.device.host_transfers);
    env.check_status_quiet("after TX_DATA without pstrb[0]");
    // Busy: queued behind a commit, then running.
    releases_before = env.releases_seen;
    env.commit(1'b0);
    env.transmit(8'hEE, 1'b0, 4'hF, accepted);
    env.transmit(8'hF5, 1'b0, 4'hF, accepted);
    ps2_tb_log::check_eq("second TX_DATA while one is queued", 0, accepted);
    env.wait_release(releases_before);
    env.wait_us(300);
    env.transmit(8'hF5, 1'b0, 4'hF, accepted);
    ps2_tb_log::check_eq("second TX_DATA while one runs", 0, accepted);
    env.apb.read(REG_STATUS, value);
    ps2_tb_log::check_eq("STATUS.TX_BUSY while a transfer runs", 1, value[ST_TX_BUSY]);
    env.wait_transmit();
    env.settle_replies();
    env.check_status_quiet("after the refused writes");
  endtask

  // Each transmit error the device can cause, at several stall points, each
  // followed by a good transfer; lines released after each outcome.
  task automatic test_tx_errors();
    int unsigned stall_points[3] = '{1, 5, 10};
    env.device.responder = new(PROFILE_KEYBOARD);
    enable(.glitch_len(8'd20));
    env.device.next_fault = HOST_RX_NACK;
    env.send_byte(8'hF4);
    env.settle_replies();
    env.check_status_quiet("after a NACK");
    env.send_byte(8'hF4);
    env.settle_replies();
    env.device.next_fault = HOST_RX_NO_CLOCK;
    env.send_byte(8'hEE);
    env.settle_replies();
    env.check_status_quiet("after NO_CLOCK");
    env.send_byte(8'hEE);
    env.settle_replies();
    foreach (stall_points[i]) begin
      env.device.next_fault         = HOST_RX_STALL;
      env.device.stall_after_clocks = stall_points[i];
      env.send_byte(8'hA5 ^ 8'(i));
      env.settle_replies();
      env.check_status_quiet($sformatf("after a stall after %0d clocks", stall_points[i]));
    end
    env.send_byte(8'hF5);
    env.settle_replies();
    // Device clock at both ends of the protocol's range.
    env.device.host_period_min_us = 100;
    env.device.host_period_max_us = 100;
    env.send_byte(8'h00);
    env.settle_replies();
    env.device.host_period_min_us = 60;
    env.device.host_period_max_us = 60;
    env.send_byte(8'hFF);
    env.settle_replies();
    env.check_status_quiet("after the transmit errors");
    ps2_tb_log::check_eq("transmit errors seen", 2 + 3, env.tx_errors_seen);
  endtask

  // Glitches shorter than the filter on both lines during transfers.
  task automatic test_tx_glitch();
    env.device.responder = new(PROFILE_KEYBOARD);
    enable(.glitch_len(8'd60));
    env.glitch.edge_chance = 200;
    env.device.host_glitch = 1'b1;
    for (int i = 0; i < 10; i++) begin
      env.send_byte(8'(i * 37 + 5));
      env.settle_replies();
    end
    env.device.host_glitch = 1'b0;
    env.check_status_quiet("after transfers with glitches");
    ps2_tb_log::check(env.glitch.pulses > 20, "glitch pulses during transfers", 20,
                      env.glitch.pulses);
  endtask

  // Reset in the middle of a transfer, at several points: both lines
  // released at once, registers at reset, then the block works again.
  task automatic test_tx_reset();
    int unsigned cut_points[4] = '{0, 2, 6, 10};
    env.device.responder = new(PROFILE_NONE);
    foreach (cut_points[i]) begin
      bit          accepted;
      int unsigned transfers_before;
      enable(.glitch_len(8'd20));
      transfers_before = env.device.host_transfers;
      env.transmit(8'h5A, 1'b0, 4'hF, accepted);
      // Point 0: in the hold; k > 0: after k device clocks of the transfer.
      if (cut_points[i] == 0) begin
        while (!line_vif.clk_oe) env.wait_cycles(16);
        env.wait_us(50);
      end else begin
        int unsigned falls_before;
        while (!line_vif.data_oe) env.wait_cycles(16);
        falls_before = line_vif.settled_fall_count;
        while (line_vif.settled_fall_count < falls_before + cut_points[i]) env.wait_cycles(16);
        env.wait_us(10);
      end
      env.reader.pause();
      line_vif.drive.presetn = 1'b0;
      env.wait_cycles(2);
      ps2_tb_log::check_eq("ps2_clk_oe_o in reset mid-transfer", 0, line_vif.clk_oe);
      ps2_tb_log::check_eq("ps2_data_oe_o in reset mid-transfer", 0, line_vif.data_oe);
      env.wait_cycles(RESET_CYCLES);
      env.model.reset();
      env.reset_copies();
      line_vif.drive.presetn = 1'b1;
      env.wait_cycles(4);
      check_reset_values("after a reset mid-transfer", 1'b0);
      env.reader.resume();
      // The device finishes or gives up on its own; its entry is not checked.
      if (cut_points[i] > 0) begin
        while (env.device.host_transfers == transfers_before) env.wait_us(50);
        void'(env.device.host_rx_log.pop_front());
        env.tx_cut_logged++;
      end else begin
        env.wait_us(500);
        ps2_tb_log::check_eq("device transfers after a reset in the hold", transfers_before,
                             env.device.host_transfers);
      end
      env.wait_us(200);
      enable(.glitch_len(8'd20));
      env.send_byte(8'hC3);
      env.device.send_frame(8'h1A);
      env.settle();
      env.check_status_quiet("after a reset mid-transfer and a good transfer");
    end
  endtask

  // Forced hold across the post-stop window: ACTIVE.TIMEOUT_US = 850 gives a
  // wait limit of W = 728 ticks, and each COMMIT is written mid-frame, in the
  // middle of a tick period, so that its W-th tick lands at a stepped offset
  // from the device's stop edge (reference timing: 800 us after the start
  // edge). A tick before the receiver takes the stop edge forces the hold
  // there (the byte is cut and resent); from the stop edge on, the hold waits
  // for the guard's end (the clock high POST_STOP_US) and nothing is resent.
  task automatic test_post_stop();
    localparam int unsigned TIMEOUT_US = 850;
    localparam int unsigned WAIT_TICKS = TIMEOUT_US - GUARD_MAX_US - 2;
    localparam int unsigned GLITCH_LEN = 4;
    localparam int unsigned WIDE_OFFSETS = 48;
    // The device's resolve delay at this filter length (sync + 3 L + 64).
    localparam int unsigned DEVICE_RESOLVE_CYCLES = TB_SYNC_STAGES + 3 * GLITCH_LEN + 64;
    localparam int unsigned OFFSETS = WIDE_OFFSETS + 16;
    longint unsigned tick_phase;
    int unsigned     cut_seen;
    int unsigned     guarded_seen;
    int unsigned     skipped;
    int unsigned     moved;
    moved        = 0;
    cut_seen     = 0;
    guarded_seen = 0;
    skipped      = 0;
    enable(.glitch_len(GLITCH_LEN), .timeout_us(TIMEOUT_US));
    // Holds start two cycles after the tick that starts them.
    tick_phase = (line_vif.oe_rise_cycle - 2) % TB_CLK_MHZ;
    for (int i = 0; i < OFFSETS; i++) begin
      int              offset_cycles;
      longint unsigned stop_fall;
      longint unsigned stop_taken;
      longint unsigned write_at;
      longint unsigned forced_tick;
      longint unsigned access_cycle;
      int unsigned     aborts_before;
      int unsigned     starts_before;
      int unsigned     releases_before;
      bit              cut_expected;
      // From 40 us before the stop edge to 110 us after it, in steps that
      // are not a whole number of ticks.
      offset_cycles = -40 * int'(TB_CLK_MHZ) + i * (150 * int'(TB_CLK_MHZ) / WIDE_OFFSETS) + i * 7;
      // Then within a tick period either side of the edge, in 40-cycle steps
      // (the random start phase spreads the tick over the period).
      if (i >= WIDE_OFFSETS) begin
        offset_cycles = -300 + (i - WIDE_OFFSETS) * 40;
      end
      aborts_before   = env.device.aborts;
      starts_before   = env.device.start_falls;
      releases_before = env.releases_seen;
      env.wait_cycles($urandom_range(TB_CLK_MHZ - 1, 0));
      fork
        env.device.send_frame(8'h10 + 8'(i));
        begin
          longint unsigned first_tick;
          while (env.device.start_falls == starts_before) env.wait_cycles(4);
          stop_fall   = env.device.last_start_fall_cycle + 800 * TB_CLK_MHZ;
          // The receiver takes the stop edge once the synchronizer and the
          // filter pass it.
          stop_taken  = stop_fall + TB_SYNC_STAGES + GLITCH_LEN;
          forced_tick = longint'(stop_fall) + longint'(offset_cycles);
          forced_tick = forced_tick - (forced_tick + TB_CLK_MHZ - tick_phase) % TB_CLK_MHZ;
          // The device model calls a hold that starts within its resolve
          // delay after a stop fall ambiguous (an error): such a tick is
          // moved one period earlier, where the hold cuts the frame.
          if (forced_tick + 4 > stop_fall && forced_tick <= stop_fall + DEVICE_RESOLVE_CYCLES) begin
            forced_tick -= TB_CLK_MHZ;
            moved++;
          end
          // Written half a tick period before the first tick it counts.
          first_tick = forced_tick - longint'(WAIT_TICKS - 1) * TB_CLK_MHZ;
          write_at   = first_tick - TB_CLK_MHZ / 2;
          if (write_at <= tb_cycle()) begin
            ps2_tb_log::error($sformatf(
                              "post-stop: COMMIT due in cycle %0d, now %0d", write_at, tb_cycle()));
          end else begin
            env.wait_cycles(write_at - tb_cycle());
          end
          env.commit(1'b0);
        end
      join
      env.wait_release(releases_before);
      env.settle();
      // The commit's access phase must still sit inside the tick period
      // before first_tick (the bus can be busy a few cycles).
      access_cycle = env.last_commit_cycle;
      ps2_tb_log::check(
        access_cycle + TB_CLK_MHZ > forced_tick - longint'(WAIT_TICKS - 1) *
                          TB_CLK_MHZ && access_cycle + 2 < forced_tick -
                          longint'(WAIT_TICKS - 1) * TB_CLK_MHZ,
        "post-stop: COMMIT access phase in the tick period before its first tick", write_at,
        access_cycle);
      cut_expected = forced_tick + 1 < stop_taken;
      $display("post-stop offset %0d: wait limit at stop edge %0d cycles, hold at %0d, resent %0d",
               i, longint'(forced_tick) - longint'(stop_fall),
               longint'(env.last_hold_rise) - longint'(stop_fall),
               env.device.aborts - aborts_before);
      if (forced_tick + 4 >= stop_fall && forced_tick <= stop_taken + 2) begin
        // Within a few cycles of the edge: the device model cannot tell
        // which copy the receiver took; only the scoreboard judges it.
        skipped++;
      end else if (cut_expected) begin
        cut_seen++;
        ps2_tb_log::check_eq($sformatf(
                             "forced hold %0d cycles from the stop edge: hold start", offset_cycles
                             ), forced_tick + 2, env.last_hold_rise);
        ps2_tb_log::check_eq("forced hold before the stop edge: bytes resent", aborts_before + 1,
                             env.device.aborts);
      end else begin
        guarded_seen++;
        ps2_tb_log::check_eq("forced hold after the stop edge: bytes resent", aborts_before,
                             env.device.aborts);
        ps2_tb_log::check(
          env.last_hold_rise >= env.device.last_stop_rise_cycle + POST_STOP_US * TB_CLK_MHZ,
          "forced hold after the stop edge: not before the guard's end",
          env.device.last_stop_rise_cycle + POST_STOP_US * TB_CLK_MHZ, env.last_hold_rise);
        if (forced_tick >= env.device.last_stop_rise_cycle + (POST_STOP_US + 2) * TB_CLK_MHZ) begin
          ps2_tb_log::check(env.last_hold_rise <= forced_tick + 2,
                            "forced hold after the guard: at its wait limit or earlier",
                            forced_tick + 2, env.last_hold_rise);
        end
      end
      ps2_tb_log::check_eq("forced hold: aligned to the tick", (tick_phase + 2) % TB_CLK_MHZ,
                           env.last_hold_rise % TB_CLK_MHZ);
    end
    $display(
      "post-stop offsets: %0d cut before the stop edge, %0d after it, %0d at the edge, %0d moved",
      cut_seen, guarded_seen, skipped, moved);
    ps2_tb_log::check(cut_seen >= 8 && guarded_seen >= 8, "offsets on both sides of the stop edge",
                      8, (cut_seen < guarded_seen) ? cut_seen : guarded_seen);
    env.check_status_quiet("after the post-stop offsets");
  endtask

  // Re-arming after a STOP, a START and a TIMEOUT error (stall with the
  // clock held low, then held high) at the protocol's fastest device timing
  // ("The PS/2 Mouse/Keyboard Protocol", communication): two good bytes right
  // behind each error, each start edge 60 us after the previous rising edge,
  // then a pause. The reference model expects every byte the device clocked
  // whole; the scoreboard judges order, loss and extras.
  task automatic test_rearm_after_error();
    localparam int unsigned TIMEOUT_US = 800;
    localparam int unsigned STALL_US = 900;
    localparam int unsigned PAUSE_US = 200;
    localparam int unsigned STALL_AFTER_D3 = 5;
    localparam int unsigned EVENTS = 12;
    localparam longint unsigned START_GAP_CYCLES = 60 * TB_CLK_MHZ;
    int unsigned seen_before;
    int unsigned pushed_before;
    int unsigned checked_before;
    enable(.glitch_len(8'd50), .timeout_us(TIMEOUT_US));
    env.device.fast_timing = 1'b1;
    seen_before            = env.scoreboard.seen_events.size();
    pushed_before          = env.model.events_pushed;
    checked_before         = env.scoreboard.checked;
    for (int fault = 0; fault < 4; fault++) begin
      case (fault)
        0: env.device.send_frame(8'h33, .stop_bit(1'b0));
        1: env.device.send_lone_pulse();
        default:
        env.device.send_frame(8'h33, .stall_after(STALL_AFTER_D3), .stall_low(fault == 2),
                              .stall_us(STALL_US));
      endcase
      env.device.send_frame(8'h1C);
      env.device.send_frame(8'h32);
      env.device.idle_us(PAUSE_US);
    end
    env.device.fast_timing = 1'b0;
    env.settle();
    $display("rearm: %0d events read, %0d expected by the model",
             env.scoreboard.seen_events.size() - seen_before,
             env.model.events_pushed - pushed_before);
    foreach (env.scoreboard.seen_events[i]) begin
      if (i >= seen_before) begin
        $display("rearm: event %0d %s", i - seen_before, ps2_scoreboard::describe(
                 env.scoreboard.seen_events[i]));
      end
    end
    $display("FIGURE rearm_events read=%0d expected=%0d matched=%0d start_gap_min_cycles=%0d",
             env.scoreboard.seen_events.size() - seen_before,
             env.model.events_pushed - pushed_before, env.scoreboard.checked - checked_before,
             env.device.start_gap_min_cycles);
    // The device did what the test says: every byte clocked whole (no hold
    // cut one), one START and two TIMEOUT faults, the shortest gap 60 us.
    ps2_tb_log::check_eq("rearm: bytes the device resent", 0, env.device.aborts);
    ps2_tb_log::check_eq("rearm: START faults reaching the host", 1, env.device.start_errors);
    ps2_tb_log::check_eq("rearm: stalls reaching the host", 2, env.device.timeouts);
    ps2_tb_log::check(
      env.device.start_gap_min_cycles >= START_GAP_CYCLES &&
                        env.device.start_gap_min_cycles <= START_GAP_CYCLES + 8,
      "rearm: shortest clock rise to start edge (cycles)", START_GAP_CYCLES,
      env.device.start_gap_min_cycles);
    ps2_tb_log::check_eq("rearm: events the model expects", EVENTS,
                         env.model.events_pushed - pushed_before);
    ps2_tb_log::check_eq("rearm: events matched in order by the scoreboard", EVENTS,
                         env.scoreboard.checked - checked_before);
    ps2_tb_log::check_eq("rearm: events read", EVENTS,
                         env.scoreboard.seen_events.size() - seen_before);
    ps2_tb_log::check_eq("rearm: events the model dropped", 0, env.model.drops);
    expect_irq_status("OVERFLOW after the re-arm cases", IRQ_OVERFLOW, 1'b0);
    env.check_status_quiet("after the re-arm cases");
  endtask

  // A COMMIT written straight after a TX_DATA write waits behind the
  // transfer; a keyboard that answers the request to send after 8 ms (the
  // protocol allows 15 ms) keeps it waiting past TIMEOUT_US + INHIBIT_US from
  // its write, the Targets table's measurement point. A known issue: the run
  // fails on that check, and on nothing else.
  task automatic test_commit_behind_tx();
    localparam int unsigned RTS_DELAY_US = 8000;
    localparam int unsigned NEW_GLITCH_LEN = 40;
    bit          accepted;
    int unsigned releases_before;
    env.device.responder = new(PROFILE_KEYBOARD);
    enable();
    env.device.rts_delay_min_us = RTS_DELAY_US;
    env.device.rts_delay_max_us = RTS_DELAY_US;
    releases_before             = env.releases_seen;
    env.transmit(8'hF4, 1'b0, 4'hF, accepted);
    ps2_tb_log::check_eq("TX_DATA write of F4 accepted", 1, accepted);
    env.write_config(ps2_env::config_word(
                     ps2_env::make_config(1'b1, 2'd0, 1'b0, 1'b0, NEW_GLITCH_LEN, TB_TIMEOUT_US)));
    env.commit(1'b0);
    expect_status_busy("COMMIT behind a transmit", 1'b1, 1'b1);
    env.wait_transmit();
    env.settle_replies();
    env.wait_release(releases_before);
    ps2_tb_log::check_eq("ACTIVE.GLITCH_LEN after the commit behind the transmit", NEW_GLITCH_LEN,
                         env.active.glitch_len);
    ps2_tb_log::check_eq("commits measured behind a transmit", 1, env.commits_behind_tx);
    env.device.rts_delay_min_us = 0;
    env.device.rts_delay_max_us = 100;
    env.device.key_event(KEY_A);
    env.settle();
    env.check_status_quiet("after the commit behind a transmit");
  endtask

  // ------------------------------------------------------------ random, mixed

  // A keyboard command with its argument, if any, each byte after the
  // replies to the one before; now and then the device NACKs a byte.
  task automatic random_host_command();
    bit [7:0] commands[7] = '{8'hED, 8'hF3, 8'hEE, 8'hF2, 8'hF4, 8'hF5, 8'hFF};
    bit [7:0] command;
    command = commands[$urandom_range(6, 0)];
    if ($urandom_range(9, 0) == 0) begin
      env.device.next_fault = HOST_RX_NACK;
    end
    env.send_byte(command);
    env.settle_replies();
    if (command == 8'hED || command == 8'hF3) begin
      env.send_byte((command == 8'hED) ? 8'($urandom_range(7, 0)) : 8'($urandom_range(8'h7F, 0)));
      env.settle_replies();
    end
  endtask

  // Reset while the device is mid-byte, then the port enabled again.
  task automatic random_reset();
    fork
      env.device.send_frame(random_code());
      begin
        int unsigned pulse;
        pulse = $urandom_range(10, 2);
        while (env.device.pulse_now < pulse) begin
          env.wait_cycles(100);
        end
        env.reader.pause();
        apply_reset();
        check_reset_values("after a reset in the random run", 1'b0);
        env.reader.resume();
      end
    join
    resets_done++;
    enable(.glitch_len($urandom_range(TB_GLITCH_MAX, 8)));
  endtask

  // FLUSH with events queued (the reader held back), between frames.
  task automatic random_flush();
    bit [31:0] value;
    env.reader.pause();
    repeat ($urandom_range(3, 1)) env.device.send_frame(random_code());
    env.wait_us(20);
    env.flush();
    env.apb.read(REG_STATUS, value);
    ps2_tb_log::check_eq("STATUS.EMPTY after FLUSH", 1, value[ST_EMPTY]);
    env.reader.resume();
    flushes_done++;
  endtask

  // A COMMIT during the next key action, after one of its bytes.
  task automatic random_commit_during_action();
    int unsigned done_before;
    bit          action_done;
    action_done = 1'b0;
    done_before = env.device.bytes_done;
    fork
      begin
        random_key_action();
        action_done = 1'b1;
      end
      begin
        while (env.device.bytes_done == done_before && !action_done) begin
          env.wait_cycles(TB_CLK_MHZ);
        end
        env.wait_cycles($urandom_range(10 * TB_CLK_MHZ, 0));
        env.write_config(ps2_env::config_word(random_config()));
        env.commit(1'b1);
      end
    join
  endtask

  // Random frames as in test_random, mixed with host commands and keyboard
  // replies, stalled frames (receive timeouts), FLUSH, commits and resets.
  task automatic test_random_mix(int unsigned frames);
    env.device.random_timing = 1'b1;
    env.device.responder     = new(PROFILE_KEYBOARD);
    enable(.glitch_len($urandom_range(TB_GLITCH_MAX, 8)));
    env.glitch.enabled = 1'b1;
    while (env.device.frames_received < frames) begin
      int unsigned pick;
      pick = $urandom_range(99, 0);
      // From half-way on, a kind of action not taken yet is taken next, so
      // every run has each of them whatever its seed.
      if (env.device.frames_received >= frames / 2) begin
        if (env.tx_accepted == 0) begin
          pick = 0;
        end else if (env.device.timeouts == 0) begin
          pick = 14;
        end else if (flushes_done == 0) begin
          pick = 18;
        end else if (resets_done == 0) begin
          pick = 21;
        end
      end
      if (pick < 14) begin
        random_host_command();
      end else if (pick < 18) begin
        env.device.send_frame(random_code(), .stall_after($urandom_range(10, 1)));
      end else if (pick < 21) begin
        random_flush();
      end else if (pick < 23) begin
        random_reset();
      end else if (pick < 27) begin
        random_commit_during_action();
      end else begin
        random_key_action();
      end
    end
    env.settle(200);
    env.check_status_quiet("after the mixed random run");
    $display(
      "random mix: %0d host bytes, %0d transmit errors, %0d timeouts, %0d flushes, %0d resets",
      env.tx_accepted, env.tx_errors_seen, env.device.timeouts, flushes_done, resets_done);
    ps2_tb_log::check(
      env.tx_accepted > 0 && flushes_done > 0 && resets_done > 0 && env.device.timeouts > 0,
      "mixed random run: every kind of action taken", 1,
      env.tx_accepted > 0 && flushes_done > 0 && resets_done > 0 && env.device.timeouts > 0);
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

  // ------------------------------------------------------------ flow control

  // A keyboard typing in bursts into its 16-byte buffer, software reading
  // far slower, commits (FLOW_LEVEL changes), keyboard commands with replies
  // and reader pauses: with FLOW_EN set nothing overflows or is lost; with
  // FLOW_EN clear the FIFO drops the newest events and sets OVERFLOW.
  task automatic test_flow(bit enable, int unsigned frames);
    ps2_flow_tests flow;
    flow = new(flow_env, line_vif);
    flow.run(test_name, enable, frames);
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
    if (test_plusarg() == "random") begin
      return longint'(frames_plusarg()) * 480_000 + 40_000_000;
    end
    if (test_plusarg() == "random_mix") begin
      return longint'(frames_plusarg()) * 1_600_000 + 40_000_000;
    end
    if (test_plusarg() == "flow_slow" || test_plusarg() == "flow_off") begin
      return longint'(frames_plusarg()) * 4_000_000 + 200_000_000;
    end
    return 64'd400_000_000;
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
      "reference":         test_reference();
      "typematic":         test_typematic();
      "prefix":            test_prefix();
      "bad_input":         test_bad_input();
      "fifo":              test_fifo();
      "commit_idle":       test_commit_idle();
      "commit_boundary":   test_commit_boundary();
      "commit_forced":     test_commit_forced();
      "glitch_change":     test_glitch_change();
      "reset_mid_byte":    test_reset_mid_byte();
      "random_init":       test_random_init();
      "random":            test_random(frames);
      "kbd_bringup":       test_kbd_bringup();
      "mouse_bringup":     test_mouse_bringup();
      "tx_during_frame":   test_tx_during_frame();
      "tx_commit_order":   test_tx_commit_order();
      "tx_refused":        test_tx_refused();
      "tx_errors":         test_tx_errors();
      "tx_glitch":         test_tx_glitch();
      "tx_reset":          test_tx_reset();
      "post_stop":         test_post_stop();
      "rearm_after_error": test_rearm_after_error();
      "commit_behind_tx":  test_commit_behind_tx();
      "random_mix":        test_random_mix(frames);
      "flow_slow":         test_flow(1'b1, frames);
      "flow_off":          test_flow(1'b0, frames);
      default:             ps2_tb_log::error({"unknown test ", test_name});
    endcase
    env.reader.pause();
    env.finish(test_name);
  endtask
endclass

`endif
