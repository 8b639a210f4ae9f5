// Test environment of the top level: builds the driver, device, glitch
// injector, reader, reference model and scoreboard; tracks the shadow and
// active configuration; monitors every commit (bound, hold length, ACTIVE,
// COMMIT_DONE) and prints the figures.
`ifndef PS2_ENV_SVH
`define PS2_ENV_SVH

class ps2_env;
  localparam int unsigned MONITOR_POLL_CYCLES = 64;

  virtual ps2_apb_if  apb_vif;
  virtual ps2_line_if line_vif;
  apb_driver          apb;
  ps2_ref_model       model;
  ps2_scoreboard      scoreboard;
  ps2_glitch          glitch;
  ps2_device          device;
  ps2_reader          reader;

  // Register copies as the specification says they must read.
  ps2_config_t        shadow;
  ps2_config_t        active;
  // COMMIT writes not yet served: access-phase cycle and the timeout that
  // bounds them (ACTIVE.TIMEOUT_US at the write).
  longint unsigned    commit_w_cycles   [$];
  int unsigned        commit_w_timeout  [$];
  int unsigned        releases_seen;
  int unsigned        rises_seen;
  // Figures.
  int unsigned        commits_done;
  longint unsigned    commit_max_cycles;
  longint unsigned    commit_max_limit;
  bit                 clear_commit_done;

  function new(virtual ps2_apb_if apb_vif, virtual ps2_line_if line_vif);
    this.apb_vif      = apb_vif;
    this.line_vif     = line_vif;
    apb               = new(apb_vif);
    model             = new(TB_FIFO_DEPTH);
    scoreboard        = new(model);
    glitch            = new(line_vif);
    device            = new(line_vif, model, glitch);
    reader            = new(apb, device, scoreboard, model, line_vif);
    commits_done      = 0;
    commit_max_cycles = 0;
    commit_max_limit  = 0;
    clear_commit_done = 1'b1;
    releases_seen     = 0;
    rises_seen        = 0;
    reset_copies();
  endfunction

  static function ps2_config_t reset_config();
    ps2_config_t cfg;
    cfg            = '0;
    cfg.glitch_len = TB_GLITCH_MAX;
    cfg.timeout_us = TB_TIMEOUT_US;
    return cfg;
  endfunction

  function void reset_copies();
    shadow = reset_config();
    active = reset_config();
    commit_w_cycles.delete();
    commit_w_timeout.delete();
    apb.commit_write_cycles.delete();
    line_vif.drive.glitch_len_next = TB_GLITCH_MAX;
    glitch.limit_to(active.glitch_len);
    device.timeout_us = active.timeout_us;
  endfunction

  // CONFIG / ACTIVE register image of a configuration set, and back.
  static function bit [31:0] config_word(ps2_config_t cfg);
    return {
      cfg.timeout_us, cfg.glitch_len, 3'b000, cfg.raw_mode, cfg.suppress, cfg.parity, cfg.enable
    };
  endfunction

  static function ps2_config_t config_fields(bit [31:0] word);
    ps2_config_t cfg;
    cfg.enable     = word[0];
    cfg.parity     = parity_sense_e'(word[2:1]);
    cfg.suppress   = word[3];
    cfg.raw_mode   = word[4];
    cfg.glitch_len = word[15:8];
    cfg.timeout_us = word[31:16];
    return cfg;
  endfunction

  // CONFIG as a register read shows it after a write: pstrb merge, then the
  // clamps of the register table.
  static function ps2_config_t config_after_write(ps2_config_t old_cfg, bit [31:0] wdata,
                                                  bit [3:0] strb);
    bit          [31:0] old_value;
    bit          [31:0] merged;
    ps2_config_t        cfg;
    old_value = config_word(old_cfg);
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    end
    cfg = config_fields(merged);
    if (cfg.parity == PARITY_RSVD) begin
      cfg.parity = PARITY_ODD;
    end
    if (cfg.glitch_len > TB_GLITCH_MAX) begin
      cfg.glitch_len = TB_GLITCH_MAX;
    end
    if (cfg.timeout_us < 2) begin
      cfg.timeout_us = 2;
    end
    return cfg;
  endfunction

  static function ps2_config_t make_config(bit enable, bit [1:0] parity, bit suppress, bit raw,
                                           int unsigned glitch_len, int unsigned timeout_us);
    ps2_config_t cfg;
    cfg            = '0;
    cfg.enable     = enable;
    cfg.parity     = parity_sense_e'(parity);
    cfg.suppress   = suppress;
    cfg.raw_mode   = raw;
    cfg.glitch_len = glitch_len;
    cfg.timeout_us = timeout_us;
    return cfg;
  endfunction

  // Drive point alignment: every thread starts here and waits in whole cycles.
  task automatic align();
    #(tb_to_drive_point());
  endtask

  task automatic wait_cycles(longint unsigned cycles);
    if (cycles > 0) begin
      #(TB_CYCLE_PS * cycles);
    end
  endtask

  task automatic wait_us(int unsigned microseconds);
    wait_cycles(longint'(microseconds) * TB_CLK_MHZ);
  endtask

  task automatic write_config(bit [31:0] wdata, bit [3:0] strb = 4'hF);
    bit [31:0] readback;
    shadow = config_after_write(shadow, wdata, strb);
    apb.write(REG_CONFIG, wdata, strb);
    apb.read(REG_CONFIG, readback);
    ps2_tb_log::check_eq("CONFIG after a write (merge and clamps)", config_word(shadow), readback);
  endtask

  // COMMIT of the shadow as it is now. The glitch injector keeps below both
  // the active and the new filter length until the release.
  task automatic commit(bit wait_done = 1'b1);
    int unsigned releases_before;
    releases_before                = releases_seen;
    line_vif.drive.glitch_len_next = shadow.glitch_len;
    glitch.limit_to(
      (shadow.glitch_len < active.glitch_len) ? shadow.glitch_len : active.glitch_len);
    commit_w_timeout.push_back(active.timeout_us);
    apb.write(REG_CMD, 32'h1);
    commit_w_cycles.push_back(apb.commit_write_cycles.pop_back());
    if (wait_done) begin
      wait_release(releases_before);
    end
  endtask

  task automatic wait_release(int unsigned releases_before);
    while (releases_seen == releases_before) begin
      wait_cycles(MONITOR_POLL_CYCLES);
    end
  endtask

  task automatic configure(ps2_config_t cfg, bit wait_done = 1'b1);
    write_config(config_word(cfg));
    commit(wait_done);
  endtask

  task automatic flush();
    apb.write(REG_CMD, 32'h2);
    model.flush();
  endtask

  // Commit monitor: every hold must belong to a COMMIT; at each release the
  // swap is applied to the model, and the figures and registers checked.
  task automatic monitor_commits();
    forever begin
      wait_cycles(MONITOR_POLL_CYCLES);
      if (line_vif.oe_rise_count != rises_seen) begin
        rises_seen = line_vif.oe_rise_count;
        if (commit_w_cycles.size() == 0) begin
          ps2_tb_log::error(
            $sformatf("clock hold at cycle %0d without a pending COMMIT", line_vif.oe_rise_cycle));
        end
      end
      if (line_vif.oe_fall_count != releases_seen) begin
        handle_release();
      end
    end
  endtask

  task automatic handle_release();
    longint unsigned        release_cycle;
    longint unsigned        hold_cycles;
    bit              [31:0] readback;
    release_cycle = line_vif.oe_fall_cycle;
    hold_cycles   = line_vif.oe_fall_cycle - line_vif.oe_rise_cycle;
    ps2_tb_log::check_eq("clock hold length in cycles (INHIBIT_US x CLK_MHZ)",
                         TB_INHIBIT_US * TB_CLK_MHZ, hold_cycles);
    if (commit_w_cycles.size() == 0) begin
      ps2_tb_log::error("clock released without a pending COMMIT");
    end
    while (commit_w_cycles.size() > 0 && commit_w_cycles[0] < release_cycle) begin
      longint unsigned w;
      longint unsigned limit;
      longint unsigned bound;
      longint unsigned taken;
      w     = commit_w_cycles.pop_front();
      limit = longint'(commit_w_timeout[0] + TB_INHIBIT_US) * TB_CLK_MHZ;
      bound = longint'(commit_w_timeout[0] - 1 + TB_INHIBIT_US) * TB_CLK_MHZ + 2;
      void'(commit_w_timeout.pop_front());
      taken = release_cycle - w;
      commits_done++;
      if (taken > commit_max_cycles) begin
        commit_max_cycles = taken;
        commit_max_limit  = limit;
      end
      ps2_tb_log::check(taken <= limit, $sformatf(
                        "COMMIT written in cycle %0d: cycles to the release (target)", w), limit,
                        taken);
      ps2_tb_log::check(taken <= bound, $sformatf(
                        "COMMIT written in cycle %0d: cycles to the release (bound)", w), bound,
                        taken);
    end
    releases_seen = line_vif.oe_fall_count;
    // The swap took the shadow of its cycle (the tests never write CONFIG
    // while a commit is pending).
    active        = shadow;
    model.set_config(active.enable, active.parity, active.suppress, active.raw_mode);
    glitch.limit_to(active.glitch_len);
    device.timeout_us = active.timeout_us;
    apb.read(REG_ACTIVE, readback);
    ps2_tb_log::check_eq("ACTIVE after the release", config_word(active), readback);
    apb.read(REG_IRQ_STATUS, readback);
    ps2_tb_log::check_eq("IRQ_STATUS.COMMIT_DONE after the release", 1, readback[IRQ_COMMIT_DONE]);
    if (clear_commit_done) begin
      apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    end
  endtask

  // STATUS of a quiet port (no frame, no commit) against the model.
  task automatic check_status_quiet(string where, bit line_idle = 1'b1);
    bit [31:0] status;
    apb.read(REG_STATUS, status);
    ps2_tb_log::check_eq({where, ": STATUS.LEVEL"}, model.pending(), status[ST_LEVEL_LSB+:9]);
    ps2_tb_log::check_eq({where, ": STATUS.EMPTY"}, model.pending() == 0, status[ST_EMPTY]);
    ps2_tb_log::check_eq({where, ": STATUS.FULL"}, model.pending() == TB_FIFO_DEPTH,
                         status[ST_FULL]);
    ps2_tb_log::check_eq({where, ": STATUS.RX_BUSY"}, 0, status[ST_RX_BUSY]);
    ps2_tb_log::check_eq({where, ": STATUS.COMMIT_BUSY"}, 0, status[ST_COMMIT_BUSY]);
    ps2_tb_log::check_eq({where, ": STATUS.TX_BUSY"}, 0, status[ST_TX_BUSY]);
    ps2_tb_log::check_eq({where, ": STATUS.INHIBIT"}, 0, status[ST_INHIBIT]);
    if (line_idle) begin
      ps2_tb_log::check_eq({where, ": STATUS.CLK_LEVEL"}, 1, status[ST_CLK_LEVEL]);
      ps2_tb_log::check_eq({where, ": STATUS.DATA_LEVEL"}, 1, status[ST_DATA_LEVEL]);
    end
    ps2_tb_log::check_eq({where, ": STATUS reserved bits"}, 0, {status[31:25], status[15:8]});
  endtask

  // Wait until the device is idle and every expected event has been read.
  task automatic settle(int unsigned quiet_us = 100);
    wait_us(quiet_us);
    while (model.pending() != 0 && !reader.paused) begin
      wait_us(10);
    end
  endtask

  task automatic start_threads();
    fork
      reader.run();
      glitch.run();
      monitor_commits();
    join_none
  endtask

  // End of run: figures and the pass/fail line.
  function void finish(string test_name);
    int unsigned misses;
    scoreboard.final_check();
    misses = scoreboard.report();
    $display(
      "FIGURE latency_max_cycles=%0d limit=%0d measured=%0d violations=%0d first_nonempty_read_max=%0d",
      reader.latency_max, reader.latency_max_limit, reader.latency_measured,
      reader.latency_violations, reader.first_nonempty_max);
    $display("FIGURE latency_max_over_limit=%0d", reader.latency_max_excess);
    $display("FIGURE commit_max_cycles=%0d limit=%0d commits=%0d", commit_max_cycles,
             commit_max_limit, commits_done);
    $display("FIGURE wrong_or_lost_events=%0d frames=%0d", misses, device.frames_received);
    $display(
      "run %s: frames %0d, attempts %0d, resent %0d, start errors %0d, timeouts %0d, glitches %0d, DATA reads %0d, cycles %0d",
      test_name, device.frames_received, device.attempts, device.aborts, device.start_errors,
      device.timeouts, glitch.pulses, reader.data_reads, tb_cycle());
    if (misses != 0) begin
      ps2_tb_log::error($sformatf("scoreboard: %0d wrong, lost or extra events", misses));
    end
    ps2_tb_log::checks += scoreboard.checked;
    if (apb_vif.idle_output_errors != 0) begin
      ps2_tb_log::error(
        $sformatf(
        "APB outputs not 0 outside access phases in %0d cycles", apb_vif.idle_output_errors));
    end
    if (line_vif.data_oe_errors != 0) begin
      ps2_tb_log::error(
        $sformatf("ps2_data_oe_o high in %0d cycles (no transmitter)", line_vif.data_oe_errors));
    end
    if (ps2_tb_log::errors == 0 && ps2_tb_log::checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", test_name, ps2_tb_log::checks);
    end else begin
      $display("TEST FAILED: %0d errors (%0d checks)", ps2_tb_log::errors, ps2_tb_log::checks);
      $fatal(1, "test failed");
    end
  endfunction
endclass

`endif
