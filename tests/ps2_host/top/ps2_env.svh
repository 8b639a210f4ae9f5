// Test environment of the top level: builds the driver, device, glitch
// injector, reader, reference models and scoreboard; tracks the shadow and
// active configuration; follows the line sequencer's jobs (COMMIT and
// TRANSMIT) against its queue model; sends host bytes and checks what the
// device received and the outcome; measures the bounds and prints the figures.
`ifndef PS2_ENV_SVH
`define PS2_ENV_SVH

typedef enum int {
  EV_COMMIT_REQ,
  EV_TX_REQ,
  EV_HOLD_RISE,
  EV_HOLD_FALL,
  EV_DATA_OE_RISE,
  EV_TX_END
} seq_event_e;

// One input of the sequencer monitor, stamped with its cycle.
typedef struct {
  seq_event_e      kind;
  longint unsigned cycle;
  bit [15:0]       timeout_us;
  bit [7:0]        data;
} seq_event_t;

class ps2_env;
  localparam int unsigned MONITOR_POLL_CYCLES = 64;
  // Every source has reported an event this many cycles after its stamp
  // (irq_o is two cycles after the transmitter's strobe).
  localparam int unsigned SEQ_EVENT_SETTLE_CYCLES = 4;
  localparam bit [31:0] IRQ_TX_MASK = (32'h1 << IRQ_TX_DONE) | (32'h1 << IRQ_TX_ERROR);
  // Longest wait for the device's log entry after the outcome: a stalled
  // device gives up after TX_FRAME_US of its own.
  localparam int unsigned HOST_LOG_WAIT_US = TB_TX_FRAME_US + 3000;

  virtual ps2_apb_if        apb_vif;
  virtual ps2_line_if       line_vif;
  apb_driver                apb;
  ps2_ref_model             model;
  ps2_seq_model             seq;
  ps2_scoreboard            scoreboard;
  ps2_glitch                glitch;
  ps2_device                device;
  ps2_reader                reader;

  // Register copies as the specification says they must read.
  ps2_config_t              shadow;
  ps2_config_t              active;
  bit                       seq_processing;
  // Sequencer monitor inputs, and the transmit jobs it has seen end.
  seq_event_t               seq_events                  [$];
  ps2_seq_job               tx_finished                 [$];
  int unsigned              tx_outstanding;
  int unsigned              releases_seen;
  int unsigned              holds_seen;
  longint unsigned          last_release_cycle;
  longint unsigned          last_hold_rise;
  longint unsigned          last_commit_cycle;
  // Host bytes as the line carried them, with the device's traced byte count
  // at the write (for the merged list the decoder must find).
  int unsigned              host_trace_position         [$];
  bit                 [7:0] host_trace_byte             [$];
  // Transfers the device logged for bytes a reset cut (not checked).
  int unsigned              tx_cut_by_reset;
  int unsigned              tx_cut_logged;
  int unsigned              tx_accepted;
  int unsigned              tx_refusals;
  int unsigned              tx_errors_seen;
  // Figures.
  // Commits measured from their write: those written while a transmit was
  // queued or running (they wait behind it) apart from the others.
  int unsigned              commits_done;
  longint unsigned          commit_max_cycles;
  longint unsigned          commit_max_limit;
  int unsigned              commits_behind_tx;
  longint unsigned          commit_behind_tx_max_cycles;
  longint unsigned          commit_behind_tx_max_limit;
  int unsigned              tx_count;
  int unsigned              tx_violations;
  longint unsigned          tx_max_cycles;
  longint unsigned          tx_max_limit;
  real                      tx_max_fraction;
  longint unsigned          tx_longest_cycles;
  bit                       clear_commit_done;

  function new(virtual ps2_apb_if apb_vif, virtual ps2_line_if line_vif);
    this.apb_vif = apb_vif;
    this.line_vif = line_vif;
    apb = new(apb_vif);
    model = new(TB_FIFO_DEPTH);
    seq = new(TB_CLK_MHZ, TB_INHIBIT_US, TB_TX_START_US, TB_TX_FRAME_US, GUARD_MAX_US);
    scoreboard = new(model);
    glitch = new(line_vif);
    device = new(line_vif, model, glitch);
    reader = new(apb, device, scoreboard, model, line_vif);
    commits_done = 0;
    commit_max_cycles = 0;
    commit_max_limit = 0;
    commits_behind_tx = 0;
    commit_behind_tx_max_cycles = 0;
    commit_behind_tx_max_limit = 0;
    tx_count = 0;
    tx_violations = 0;
    tx_max_cycles = 0;
    tx_max_limit = 0;
    tx_max_fraction = 0.0;
    tx_longest_cycles = 0;
    tx_cut_by_reset = 0;
    tx_cut_logged = 0;
    last_hold_rise = 0;
    last_commit_cycle = 0;
    tx_accepted = 0;
    tx_refusals = 0;
    tx_errors_seen = 0;
    clear_commit_done = 1'b1;
    releases_seen = 0;
    holds_seen = 0;
    seq_processing = 1'b0;
    reset_copies();
  endfunction

  static function ps2_config_t reset_config();
    ps2_config_t cfg;
    cfg            = '0;
    cfg.glitch_len = TB_GLITCH_MAX;
    cfg.timeout_us = TB_TIMEOUT_US;
    return cfg;
  endfunction

  // After a reset: registers at their reset values, no job, no transfer.
  // Transfers in flight were cut: the device may still log them.
  function void reset_copies();
    shadow = reset_config();
    active = reset_config();
    seq.reset();
    seq_events.delete();
    tx_cut_by_reset += tx_outstanding;
    tx_outstanding = 0;
    tx_finished.delete();
    line_vif.irq_tx_only = 1'b0;
    line_vif.out_changes.delete();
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
    // A timeout below the smallest storable one (123) stores it.
    if (cfg.timeout_us < 123) begin
      cfg.timeout_us = 123;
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
    apb.write(REG_CMD, 32'h1);
    last_commit_cycle = apb.commit_write_cycles.pop_back();
    push_seq_event(EV_COMMIT_REQ, last_commit_cycle, active.timeout_us, 8'h00);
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

  // ------------------------------------------------------------ transmit
  // Transmit outcomes are timed on irq_o, so only the two transmit sources
  // may be enabled while transmits run.
  task automatic enable_tx_irq();
    if (!line_vif.irq_tx_only) begin
      apb.write(REG_IRQ_ENABLE, IRQ_TX_MASK);
      line_vif.irq_tx_only = 1'b1;
    end
  endtask

  // The cause the specification gives for what the device does.
  static function tx_error_e cause_of(host_rx_fault_e fault);
    case (fault)
      HOST_RX_NO_CLOCK: return TX_ERR_NO_CLOCK;
      HOST_RX_STALL:    return TX_ERR_TIMEOUT;
      HOST_RX_NACK:     return TX_ERR_NACK;
      default:          return TX_ERR_NONE;
    endcase
  endfunction

  // One TX_DATA write, PSLVERR predicted from the queue model and ACTIVE;
  // with strb[0] = 0 it must be ignored without PSLVERR. Returns 1 if the
  // byte was accepted. With wait_outcome, waits for and checks its outcome.
  task automatic transmit(bit [7:0] data, bit wait_outcome = 1'b1, bit [3:0] strb = 4'hF,
                          output bit accepted);
    bit              [31:0] wdata;
    bit              [31:0] rdata;
    bit                     slverr;
    bit                     refused;
    longint unsigned        setup_cycle;
    enable_tx_irq();
    // The monitor's view must be current: the refusal depends on it.
    process_seq_events_now();
    refused    = strb[0] && seq.tx_refused(active.enable);
    wdata      = {$urandom(), data};
    wdata[7:0] = data;
    if (strb[0] && !refused) begin
      host_trace_position.push_back(device.traced_bytes.size());
      host_trace_byte.push_back(data);
    end
    apb.transfer(1'b1, REG_TX_DATA, wdata, strb, rdata, slverr, setup_cycle);
    ps2_tb_log::check_eq($sformatf(
                         "PSLVERR of a TX_DATA write of %02h (strobe %b, %s)",
                         data,
                         strb,
                         refused ? "refused" : "accepted"
                         ), refused, slverr);
    accepted = strb[0] && !refused;
    if (!accepted) begin
      if (refused) begin
        tx_refusals++;
      end
      return;
    end
    tx_accepted++;
    tx_outstanding++;
    push_seq_event(EV_TX_REQ, setup_cycle + 1, active.timeout_us, data);
    if (wait_outcome) begin
      wait_transmit();
    end
  endtask

  task automatic send_byte(bit [7:0] data);
    bit accepted;
    transmit(data, 1'b1, 4'hF, accepted);
    ps2_tb_log::check_eq($sformatf("TX_DATA write of %02h accepted", data), 1, accepted);
  endtask

  // Bring the monitor's view up to now: every event stamped before this call
  // applied, by this thread or by the monitor (one of them at a time).
  task automatic process_seq_events_now();
    wait_cycles(SEQ_EVENT_SETTLE_CYCLES + 1);
    while (seq_processing) begin
      wait_cycles(8);
    end
    seq_processing = 1'b1;
    process_seq_events();
    seq_processing = 1'b0;
  endtask

  // The outcome of the oldest accepted byte: the device's log entry (data,
  // parity, stop, what it did), IRQ_STATUS and STATUS.TX_CAUSE, then the W1C.
  task automatic wait_transmit();
    ps2_seq_job             job;
    host_rx_t               entry;
    tx_error_e              cause;
    longint unsigned        log_deadline;
    bit              [31:0] value;
    while (tx_finished.size() == 0) begin
      wait_cycles(MONITOR_POLL_CYCLES);
    end
    job = tx_finished.pop_front();
    tx_outstanding--;
    log_deadline = tb_cycle() + longint'(HOST_LOG_WAIT_US) * TB_CLK_MHZ;
    while (device.host_rx_log.size() == 0 && tb_cycle() < log_deadline) begin
      wait_cycles(MONITOR_POLL_CYCLES);
    end
    if (job.end_cycle - job.request_cycles[0] > tx_longest_cycles) begin
      tx_longest_cycles = job.end_cycle - job.request_cycles[0];
    end
    if (device.host_rx_log.size() == 0) begin
      ps2_tb_log::error($sformatf("transmit of %02h: the device logged no transfer", job.data));
      cause = TX_ERR_NONE;
    end else begin
      entry = device.host_rx_log.pop_front();
      cause = cause_of(entry.fault);
      ps2_tb_log::check_eq($sformatf("transmit of %02h: cause the device expects", job.data), cause,
                           entry.expected_cause);
      if (entry.fault != HOST_RX_NO_CLOCK && entry.fault != HOST_RX_STALL) begin
        ps2_tb_log::check_eq("transmit: all 11 clocks given and the stop bit seen", 1,
                             entry.complete);
      end
      if (entry.complete) begin
        ps2_tb_log::check_eq("transmit: byte the device received", job.data, entry.data);
        ps2_tb_log::check_eq($sformatf("transmit of %02h: odd parity", job.data), 1,
                             entry.parity_ok);
        ps2_tb_log::check_eq($sformatf("transmit of %02h: stop bit 1", job.data), 1, entry.stop_ok);
      end
      if (entry.fault != HOST_RX_NO_CLOCK) begin
        // The request to send came after the hold (clock low INHIBIT_US).
        ps2_tb_log::check(entry.rts_cycle >= job.hold_rise_cycle + TB_INHIBIT_US * TB_CLK_MHZ,
                          "transmit: request to send seen after the INHIBIT_US hold",
                          job.hold_rise_cycle + TB_INHIBIT_US * TB_CLK_MHZ, entry.rts_cycle);
      end
    end
    seq.tx_outcome(cause);
    if (cause != TX_ERR_NONE) begin
      tx_errors_seen++;
    end
    apb.read(REG_IRQ_STATUS, value);
    ps2_tb_log::check_eq($sformatf("IRQ_STATUS.TX_DONE after the transfer of %02h", job.data),
                         cause == TX_ERR_NONE, value[IRQ_TX_DONE]);
    ps2_tb_log::check_eq($sformatf("IRQ_STATUS.TX_ERROR after the transfer of %02h", job.data),
                         cause != TX_ERR_NONE, value[IRQ_TX_ERROR]);
    apb.read(REG_STATUS, value);
    ps2_tb_log::check_eq("STATUS.TX_CAUSE after a transfer", seq.tx_cause,
                         value[ST_TX_CAUSE_LSB+:2]);
    ps2_tb_log::check_eq("STATUS.TX_BUSY after a transfer", seq.tx_busy(), value[ST_TX_BUSY]);
    apb.write(REG_IRQ_STATUS, IRQ_TX_MASK);
    apb.read(REG_IRQ_STATUS, value);
    ps2_tb_log::check_eq("IRQ_STATUS transmit bits after their W1C", 0, value & IRQ_TX_MASK);
  endtask

  // Wait until the device has sent its replies and every expected event has
  // been read: no settled clock fall for quiet_us (a device leaves at most
  // about 200 us between its bytes, and under 100 us between clock edges).
  task automatic settle_replies(int unsigned quiet_us = 400);
    int unsigned falls;
    int unsigned quiet;
    falls = line_vif.settled_fall_count;
    quiet = 0;
    while (quiet < quiet_us || model.pending() != 0) begin
      wait_us(20);
      if (line_vif.settled_fall_count != falls) begin
        falls = line_vif.settled_fall_count;
        quiet = 0;
      end else begin
        quiet += 20;
      end
      if (device.host_rx_log.size() != 0 && tx_outstanding == 0) begin
        ps2_tb_log::error("the device logged a host transfer no accepted TX_DATA write made");
        void'(device.host_rx_log.pop_front());
      end
    end
  endtask

  // ------------------------------------------------------- line sequencer
  // The output changes the line interface recorded since the last call, as
  // monitor events. irq_o is a flop of IRQ_STATUS AND IRQ_ENABLE: with only
  // the transmit bits enabled, its rise in cycle n means IRQ_STATUS first
  // showed the outcome in n - 1 and the transmitter's strobe came in n - 2,
  // the cycle after which both requests are 0; both pins are released from
  // n - 1 on.
  function void collect_out_changes();
    while (line_vif.out_changes.size() != 0) begin
      out_change_t change;
      change = line_vif.out_changes.pop_front();
      case (change.kind)
        OUT_CLK_OE_RISE:  push_seq_event(EV_HOLD_RISE, change.cycle, 0, 8'h00);
        OUT_CLK_OE_FALL:  push_seq_event(EV_HOLD_FALL, change.cycle, 0, 8'h00);
        OUT_DATA_OE_RISE: push_seq_event(EV_DATA_OE_RISE, change.cycle, 0, 8'h00);
        default: begin
          push_seq_event(EV_TX_END, change.cycle - 2, 0, 8'h00);
          ps2_tb_log::check_eq("ps2_data_oe_o at the transmit outcome", 0, change.data_oe);
          ps2_tb_log::check_eq("ps2_clk_oe_o at the transmit outcome", 0, change.clk_oe);
        end
      endcase
    end
  endfunction

  function void push_seq_event(seq_event_e kind, longint unsigned cycle, int unsigned timeout_us,
                               bit [7:0] data);
    seq_event_t seq_event;
    seq_event.kind       = kind;
    seq_event.cycle      = cycle;
    seq_event.timeout_us = 16'(timeout_us);
    seq_event.data       = data;
    seq_events.push_back(seq_event);
  endfunction

  // A job end sorts before a request stamped with the same cycle.
  static function int unsigned event_order(seq_event_t seq_event);
    return (seq_event.kind == EV_COMMIT_REQ || seq_event.kind == EV_TX_REQ) ? 1 : 0;
  endfunction

  // Sequencer monitor: every hold, data drive and transmit outcome must
  // belong to the job the queue model serves; at each COMMIT release the swap
  // is applied to the model and the bound and registers checked; at each
  // transmit outcome the bound is checked and the job handed to transmit().
  // Events are applied in cycle order once every source has reported them.
  task automatic monitor_line();
    forever begin
      wait_cycles(MONITOR_POLL_CYCLES);
      if (!seq_processing) begin
        seq_processing = 1'b1;
        process_seq_events();
        seq_processing = 1'b0;
      end
    end
  endtask

  task automatic process_seq_events();
    longint unsigned horizon;
    horizon = tb_cycle() - SEQ_EVENT_SETTLE_CYCLES;
    collect_out_changes();
    forever begin
      int         pick;
      seq_event_t seq_event;
      pick = -1;
      foreach (seq_events[i]) begin
        if (seq_events[i].cycle <= horizon &&
            (pick < 0 || seq_events[i].cycle < seq_events[pick].cycle ||
             (seq_events[i].cycle == seq_events[pick].cycle &&
              event_order(
            seq_events[i]
          ) < event_order(
            seq_events[pick]
          )))) begin
          pick = i;
        end
      end
      if (pick < 0) begin
        return;
      end
      seq_event = seq_events[pick];
      seq_events.delete(pick);
      apply_seq_event(seq_event);
    end
  endtask

  // Virtual: the flow-control environment (ps2_flow_env) follows flow holds.
  virtual task automatic apply_seq_event(seq_event_t seq_event);
    ps2_seq_job job;
    case (seq_event.kind)
      EV_COMMIT_REQ: begin
        void'(seq.commit_request(seq_event.cycle, seq_event.timeout_us));
      end
      EV_TX_REQ: begin
        job = seq.tx_request(seq_event.cycle, seq_event.timeout_us, seq_event.data);
        if (job == null) begin
          ps2_tb_log::error(
            $sformatf(
            "TX_DATA accepted in cycle %0d with a transmit queued or running", seq_event.cycle));
        end
      end
      EV_HOLD_RISE: begin
        if (seq.current == null || seq.current.hold_seen) begin
          ps2_tb_log::error($sformatf(
                            "clock hold at cycle %0d without a job to serve", seq_event.cycle));
        end else begin
          seq.current.hold_seen       = 1'b1;
          seq.current.hold_rise_cycle = seq_event.cycle;
        end
        last_hold_rise = seq_event.cycle;
        holds_seen++;
      end
      EV_HOLD_FALL: begin
        handle_hold_fall(seq_event.cycle);
      end
      EV_DATA_OE_RISE: begin
        // Data is pulled only by the transmitter, from TX_RTS on: after the
        // sequencer's INHIBIT_US hold and its one SEQ_TX_START cycle.
        if (seq.current == null || !seq.current.is_transmit || !seq.current.hold_seen ||
            seq_event.cycle < seq.current.hold_rise_cycle + TB_INHIBIT_US * TB_CLK_MHZ) begin
          ps2_tb_log::error($sformatf(
                            "ps2_data_oe_o rose at cycle %0d outside a transfer", seq_event.cycle));
        end
      end
      EV_TX_END: begin
        handle_tx_end(seq_event.cycle);
      end
      default: ps2_tb_log::error("sequencer monitor: unknown event");
    endcase
  endtask

  task automatic handle_hold_fall(longint unsigned fall_cycle);
    longint unsigned hold_cycles;
    if (seq.current == null || !seq.current.hold_seen) begin
      ps2_tb_log::error($sformatf("clock released at cycle %0d without a hold", fall_cycle));
      return;
    end
    hold_cycles = fall_cycle - seq.current.hold_rise_cycle;
    if (!seq.current.is_transmit) begin
      ps2_tb_log::check_eq("commit clock hold length in cycles (INHIBIT_US x CLK_MHZ)",
                           TB_INHIBIT_US * TB_CLK_MHZ, hold_cycles);
      handle_release(fall_cycle);
      return;
    end
    // TRANSMIT: INHIBIT_US, one SEQ_TX_START cycle, then TX_RTS to the next
    // tick (the clock is released there, data stays low).
    ps2_tb_log::check(
      hold_cycles >= TB_INHIBIT_US * TB_CLK_MHZ + 2 &&
        hold_cycles <= (TB_INHIBIT_US + 1) * TB_CLK_MHZ + 1,
      "transmit clock hold length in cycles (INHIBIT_US + SEQ_TX_START + TX_RTS)",
      (TB_INHIBIT_US + 1) * TB_CLK_MHZ, hold_cycles);
    seq.current.hold_done = 1'b1;
  endtask

  // A COMMIT release: the target and the bound of every write it took, from
  // that write (the Targets table's access phase), also when the commit
  // waited behind a transmit; the swap applied to the copies.
  task automatic handle_release(longint unsigned release_cycle);
    bit         [31:0] readback;
    ps2_seq_job        job;
    // The swap took the shadow of its cycle (the tests write CONFIG while a
    // commit is pending only before the swap, for a join).
    active = shadow;
    job    = seq.commit_released(release_cycle, active.timeout_us);
    foreach (job.request_cycles[i]) begin
      longint unsigned limit;
      longint unsigned bound;
      longint unsigned taken;
      string           written;
      // ACTIVE.TIMEOUT_US is the same at the write and at the job's start:
      // only this job's swap changes it.
      limit = seq.commit_target(job.timeout_us);
      bound = seq.commit_bound(job.timeout_us);
      taken = release_cycle - job.request_cycles[i];
      if (job.queued) begin
        written = $sformatf("COMMIT written in cycle %0d behind a transmit", job.request_cycles[i]);
        commits_behind_tx++;
        if (taken > commit_behind_tx_max_cycles) begin
          commit_behind_tx_max_cycles = taken;
          commit_behind_tx_max_limit  = limit;
        end
      end else begin
        written = $sformatf("COMMIT written in cycle %0d", job.request_cycles[i]);
        commits_done++;
        if (taken > commit_max_cycles) begin
          commit_max_cycles = taken;
          commit_max_limit  = limit;
        end
      end
      ps2_tb_log::check(taken <= limit, {written, ": cycles to the release (target)"}, limit,
                        taken);
      ps2_tb_log::check(taken <= bound, {written, ": cycles to the release (bound)"}, bound, taken);
    end
    releases_seen++;
    last_release_cycle = release_cycle;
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

  // A transmit outcome (strobe cycle): the bound from the TX_DATA access
  // phase to the first cycle IRQ_STATUS shows it.
  function void handle_tx_end(longint unsigned strobe_cycle);
    ps2_seq_job      job;
    longint unsigned taken;
    longint unsigned limit;
    job = seq.tx_ended(strobe_cycle, active.timeout_us);
    if (job == null) begin
      ps2_tb_log::error($sformatf(
                        "transmit outcome at cycle %0d without a transmit served", strobe_cycle));
      return;
    end
    if (!job.hold_done) begin
      ps2_tb_log::error($sformatf(
                        "transmit outcome at cycle %0d before its clock hold ended", strobe_cycle));
    end
    taken = strobe_cycle + 1 - job.request_cycles[0];
    limit = seq.tx_bound(job.timeout_us) + job.queued_limit;
    tx_count++;
    if (taken > limit) begin
      tx_violations++;
    end
    if (real'(taken) / real'(limit) > tx_max_fraction) begin
      tx_max_fraction = real'(taken) / real'(limit);
      tx_max_cycles   = taken;
      tx_max_limit    = limit;
    end
    ps2_tb_log::check(taken <= limit, $sformatf(
                      "TX_DATA written in cycle %0d: cycles to the outcome (transmit bound%s)",
                      job.request_cycles[0],
                      job.queued ? " plus the commit's" : ""
                      ), limit, taken);
    tx_finished.push_back(job);
  endfunction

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
    ps2_tb_log::check_eq({where, ": STATUS.TX_CAUSE"}, seq.tx_cause, status[ST_TX_CAUSE_LSB+:2]);
    ps2_tb_log::check_eq({where, ": STATUS reserved bits"}, 0, {status[31:25], status[15:10]});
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
      monitor_line();
      device.serve_host();
    join_none
  endtask

  static function real fraction_of(longint unsigned taken, longint unsigned limit);
    return (limit == 0) ? 0.0 : real'(taken) / real'(limit);
  endfunction

  // End of run: figures and the pass/fail line.
  function void finish(string test_name);
    int unsigned misses;
    collect_out_changes();
    scoreboard.final_check();
    misses = scoreboard.report();
    $display(
      "FIGURE latency_max_cycles=%0d limit=%0d measured=%0d violations=%0d first_nonempty_read_max=%0d",
      reader.latency_max, reader.latency_max_limit, reader.latency_measured,
      reader.latency_violations, reader.first_nonempty_max);
    $display("FIGURE latency_max_over_limit=%0d", reader.latency_max_excess);
    $display("FIGURE commit_max_cycles=%0d limit=%0d commits=%0d fraction=%0.4f", commit_max_cycles,
             commit_max_limit, commits_done, fraction_of(commit_max_cycles, commit_max_limit));
    $display("FIGURE commit_behind_tx_max_cycles=%0d limit=%0d commits=%0d fraction=%0.4f",
             commit_behind_tx_max_cycles, commit_behind_tx_max_limit, commits_behind_tx,
             fraction_of(commit_behind_tx_max_cycles, commit_behind_tx_max_limit));
    $display(
      "FIGURE transmit count=%0d worst_cycles=%0d limit=%0d worst_fraction=%0.4f violations=%0d",
      tx_count, tx_max_cycles, tx_max_limit, tx_max_fraction, tx_violations);
    $display("FIGURE wrong_or_lost_events=%0d frames=%0d", misses, device.frames_received);
    $display(
      "run %s: frames %0d, attempts %0d, resent %0d, start errors %0d, timeouts %0d, glitches %0d, DATA reads %0d, host bytes %0d (errors %0d, refused %0d), holds %0d, cycles %0d",
      test_name, device.frames_received, device.attempts, device.aborts, device.start_errors,
      device.timeouts, glitch.pulses, reader.data_reads, tx_accepted, tx_errors_seen, tx_refusals,
      holds_seen, tb_cycle());
    if (misses != 0) begin
      ps2_tb_log::error($sformatf("scoreboard: %0d wrong, lost or extra events", misses));
    end
    ps2_tb_log::checks += scoreboard.checked;
    if (apb_vif.idle_output_errors != 0) begin
      ps2_tb_log::error(
        $sformatf(
        "APB outputs not 0 outside access phases in %0d cycles", apb_vif.idle_output_errors));
    end
    // Every accepted byte ended in one outcome and one device log entry
    // (bytes cut by a reset excepted); no transfer nobody asked for.
    ps2_tb_log::check_eq("transmit outcomes not collected", 0, tx_outstanding + tx_finished.size());
    ps2_tb_log::check_eq("host transfers the device saw (accepted bytes less those a reset cut)",
                         tx_accepted - tx_cut_by_reset + tx_cut_logged, device.host_transfers);
    ps2_tb_log::check_eq("device log entries not matched to a byte", 0, device.host_rx_log.size());
    if (!seq.idle()) begin
      ps2_tb_log::error("a sequencer job is still waiting or served at the end of the run");
    end
    if (ps2_tb_log::errors == 0 && ps2_tb_log::checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", test_name, ps2_tb_log::checks);
    end else begin
      // No $fatal: the simulator's own error lines would join the bench's,
      // which alone judge a known-failing run; the exit code comes from
      // tb_ps2_host's verdict.
      $display("TEST FAILED: %0d errors (%0d checks)", ps2_tb_log::errors, ps2_tb_log::checks);
    end
  endfunction
endclass

`endif
