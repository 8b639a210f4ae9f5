// PS/2 device model. Sends by the reference article's device procedure
// (section 6): wait for clock high, 50 us, checks, set-up, pulses, retests,
// whole-byte resend after a host hold; tells the model what reached the host
// and the reader when a stop edge is near. Receives the host's bytes (host-to-
// device communication, "The PS/2 Mouse/Keyboard Protocol") and replies.
`ifndef PS2_DEVICE_SVH
`define PS2_DEVICE_SVH

typedef enum int {
  HOST_RX_OK,        // clock the frame, acknowledge
  HOST_RX_NO_CLOCK,  // never clock after the request to send
  HOST_RX_STALL,     // clock stall_after_clocks clocks, then stop for
                     // longer than TX_FRAME_US, then give up (lines released)
  HOST_RX_NACK       // clock all 11 clocks but leave data high at the 11th
} host_rx_fault_e;

// One host-to-device transfer as the device saw it.
typedef struct {
  bit [7:0]        data;            // byte sampled (meaningful if complete)
  bit              complete;        // 11 clocks given and the stop bit sampled
  bit              parity_ok;       // host parity was odd
  bit              stop_ok;         // stop bit sampled as 1
  host_rx_fault_e  fault;           // what the device did
  tx_error_e       expected_cause;  // TX_ERR_NONE: the host must report TX_DONE;
                                    // else TX_ERROR with this cause
  longint unsigned rts_cycle;       // tb cycle the request to send was seen
  longint unsigned end_cycle;       // tb cycle the device finished (lines released)
} host_rx_t;

class ps2_device;
  localparam int unsigned BITS_PER_FRAME = 11;
  localparam int unsigned STOP_INDEX = BITS_PER_FRAME - 1;
  // Reference figures of the send procedure, in microseconds.
  localparam int unsigned REF_SETUP_US = 20;
  localparam int unsigned REF_LOW_US = 40;
  localparam int unsigned REF_AFTER_US = 20;
  localparam int unsigned REF_WAIT_US = 50;
  localparam int unsigned REF_GAP_US = 110;
  // Protocol limits used in random timing.
  localparam int unsigned PHASE_MIN_US = 30;
  localparam int unsigned PHASE_MAX_US = 50;
  localparam int unsigned EDGE_MARGIN_US = 5;
  localparam int unsigned BIT_PERIOD_MAX_US = 90;
  // The protocol's fastest device ("The PS/2 Mouse/Keyboard Protocol",
  // communication): 16.7 kHz, clock low and high 30 us each, data changed
  // half-way through the high phase, the clock retested 5 us after the stop
  // bit's rising edge, the start bit driven 5 us before its falling edge, so
  // the next start edge comes 60 us after the previous stop rise.
  localparam int unsigned FAST_PHASE_US = 30;
  localparam int unsigned FAST_DATA_AFTER_RISE_US = 15;
  localparam int unsigned FAST_RETEST_US = 5;
  localparam int unsigned FAST_START_SETUP_US = 5;
  // Cycles between the window opening and the stop edge (the reader wakes
  // at least every 400 cycles when idle).
  localparam int unsigned WINDOW_LEAD_CYCLES = 1200;
  // Host-to-device transfers: the protocol's shortest clock hold before a
  // request to send, the device's clock phases, and the block's transmit
  // timers as the top level sets them.
  localparam int unsigned HOST_CLOCKS = 11;
  localparam int unsigned HOST_HOLD_MIN_US = 100;
  localparam int unsigned HOST_PERIOD_MIN_US = 2 * PHASE_MIN_US;
  localparam int unsigned HOST_PERIOD_MAX_US = 2 * PHASE_MAX_US;
  localparam int unsigned HOST_TX_START_US = TB_TX_START_US;
  localparam int unsigned HOST_TX_FRAME_US = TB_TX_FRAME_US;
  localparam int unsigned HOST_GIVE_UP_MARGIN_US = 200;
  localparam int unsigned RTS_DELAY_MIN_US = EDGE_MARGIN_US;
  localparam int unsigned ACK_RELEASE_MAX_US = 20;
  localparam int unsigned RELEASE_POLL_US = 10;
  localparam int unsigned RTS_POLL_CYCLES = 400;
  localparam int unsigned LOCK_POLL_CYCLES = 40;
  localparam int unsigned LINE_SETTLE_CYCLES = 8;

  virtual ps2_line_if       vif;
  ps2_ref_model             model;
  ps2_glitch                glitch;

  bit                       random_timing;
  // The protocol's fastest timing and shortest gap between frames, instead of
  // the reference figures (random_timing ignored while set).
  bit                       fast_timing;
  bit                       parity_even;
  // Frame timeout in effect (for stalls).
  int unsigned              timeout_us;
  longint unsigned          last_after_stop;
  longint unsigned          setup_cycles          [BITS_PER_FRAME];
  longint unsigned          low_cycles            [BITS_PER_FRAME];
  longint unsigned          after_cycles          [BITS_PER_FRAME];

  // Handshake with the reader.
  bit                       resolve_pending;
  bit                       stop_window;
  bit                       stop_resolved;
  bit                       stop_uncut;
  bit                       stop_event_expected;
  bit                       stop_measurable;
  longint unsigned          stop_settled_cycle;
  int unsigned              stop_glitch_len;

  // Counters and hooks for the tests.
  int unsigned              frames_received;
  int unsigned              attempts;
  int unsigned              aborts;
  int unsigned              start_errors;
  int unsigned              timeouts;
  int unsigned              bytes_done;
  int unsigned              start_falls;
  longint unsigned          last_start_fall_cycle;
  // Every release of the device's clock, and the shortest and longest time
  // from one to the next start edge.
  longint unsigned          last_clock_rise_cycle;
  longint unsigned          start_gap_min_cycles;
  longint unsigned          last_stop_rise_cycle;
  int unsigned              pulse_now;
  int unsigned              ambiguous_holds;
  // Resends at the step-9 retest of a byte the host had taken whole: each
  // one is a duplicated event (read by the flow tests).
  int unsigned              post_stop_resends;

  // Bytes fully clocked inside the trace window, for the sigrok cross-check.
  bit                 [7:0] traced_bytes          [             $];

  // Host-to-device transfers.
  ps2_responder             responder;
  host_rx_fault_e           next_fault;
  int unsigned              stall_after_clocks;
  bit                       host_glitch;
  int unsigned              host_period_min_us;
  int unsigned              host_period_max_us;
  int unsigned              rts_delay_min_us;
  int unsigned              rts_delay_max_us;
  host_rx_t                 host_rx_log           [             $];
  int unsigned              host_transfers;
  longint unsigned          host_low_cycles       [   HOST_CLOCKS];
  longint unsigned          host_high_cycles      [   HOST_CLOCKS];
  // Host data changes with the clock high already accounted for.
  int unsigned              host_falls_seen;
  int unsigned              host_rises_seen;
  // One user of the lines at a time: the sends of the tests and serve_host.
  // A flag a waiting thread polls (a semaphore's event wait would be tested
  // on every pass of the simulator's scheduling loop).
  bit                       line_busy;

  function new(virtual ps2_line_if vif, ps2_ref_model model, ps2_glitch glitch);
    this.vif              = vif;
    this.model            = model;
    this.glitch           = glitch;
    random_timing         = 1'b0;
    fast_timing           = 1'b0;
    parity_even           = 1'b0;
    timeout_us            = TB_TIMEOUT_US;
    last_after_stop       = REF_AFTER_US * TB_CLK_MHZ;
    resolve_pending       = 1'b0;
    stop_window           = 1'b0;
    frames_received       = 0;
    attempts              = 0;
    aborts                = 0;
    start_errors          = 0;
    timeouts              = 0;
    bytes_done            = 0;
    start_falls           = 0;
    last_clock_rise_cycle = 0;
    start_gap_min_cycles  = 64'hFFFF_FFFF_FFFF_FFFF;
    pulse_now             = 0;
    ambiguous_holds       = 0;
    post_stop_resends     = 0;
    responder             = new();
    next_fault            = HOST_RX_OK;
    stall_after_clocks    = 5;
    host_glitch           = 1'b0;
    host_period_min_us    = HOST_PERIOD_MIN_US;
    host_period_max_us    = HOST_PERIOD_MAX_US;
    rts_delay_min_us      = RTS_DELAY_MIN_US;
    rts_delay_max_us      = 100;
    host_transfers        = 0;
    host_falls_seen       = 0;
    host_rises_seen       = 0;
    line_busy             = 1'b0;
  endfunction

  static function longint unsigned us(int unsigned microseconds);
    return longint'(microseconds) * TB_CLK_MHZ;
  endfunction

  task automatic wait_cycles(longint unsigned cycles);
    if (cycles > 0) begin
      #(TB_CYCLE_PS * cycles);
    end
  endtask

  // The parity bit a correct device sends for the sense it is set to.
  function bit parity_of(bit [7:0] data);
    return parity_even ? ^data : ~^data;
  endfunction

  // Cycles from an edge to the model update: the synchronizer, a clock edge
  // moved by a pulse next to it, the filter, and margin; far inside a phase.
  function longint unsigned resolve_delay();
    int unsigned glitch_len;
    glitch_len = (vif.glitch_len_active > vif.glitch_len_next) ? vif.glitch_len_active :
        vif.glitch_len_next;
    return longint'(TB_SYNC_STAGES) + 3 * longint'(glitch_len) + 64;
  endfunction

  // Phase lengths of one attempt: the reference figures, or random inside
  // the protocol's limits (phases 30..50 us, data change at least 5 us from
  // a clock edge, bit period at most 90 us so the frame fits the timeout).
  function void plan_timing();
    for (int k = 0; k < BITS_PER_FRAME; k++) begin
      setup_cycles[k] = us(REF_SETUP_US);
      low_cycles[k]   = us(REF_LOW_US);
      after_cycles[k] = us(REF_AFTER_US);
    end
    if (fast_timing) begin
      for (int k = 0; k < BITS_PER_FRAME; k++) begin
        setup_cycles[k] = us(FAST_PHASE_US - FAST_DATA_AFTER_RISE_US);
        low_cycles[k]   = us(FAST_PHASE_US);
        after_cycles[k] = us(FAST_DATA_AFTER_RISE_US);
      end
      setup_cycles[0]          = us(FAST_START_SETUP_US);
      after_cycles[STOP_INDEX] = us(FAST_RETEST_US);
      return;
    end
    if (!random_timing) begin
      return;
    end
    setup_cycles[0] = $urandom_range(us(PHASE_MAX_US - EDGE_MARGIN_US), us(EDGE_MARGIN_US));
    for (int k = 0; k < BITS_PER_FRAME; k++) begin
      longint unsigned high_max;
      longint unsigned high_cycles;
      low_cycles[k] = $urandom_range(us(PHASE_MAX_US), us(PHASE_MIN_US));
      high_max      = us(BIT_PERIOD_MAX_US) - low_cycles[k];
      if (high_max > us(PHASE_MAX_US)) begin
        high_max = us(PHASE_MAX_US);
      end
      high_cycles     = $urandom_range(high_max, us(PHASE_MIN_US));
      after_cycles[k] = $urandom_range(high_cycles - us(EDGE_MARGIN_US), us(EDGE_MARGIN_US));
      if (k + 1 < BITS_PER_FRAME) begin
        setup_cycles[k+1] = high_cycles - after_cycles[k];
      end
    end
    // After the stop bit the retest comes 5 .. 45 us after the rising edge.
    after_cycles[STOP_INDEX] =
      $urandom_range(us(PHASE_MAX_US - EDGE_MARGIN_US), us(EDGE_MARGIN_US));
  endfunction

  // Step 1 of the procedure: release both lines, wait for clock high.
  task automatic wait_clock_high();
    vif.drive.dev_data_low = 1'b0;
    vif.drive.dev_clk_low  = 1'b0;
    while (!vif.bus_clk) begin
      wait_cycles(40);
    end
  endtask

  function void set_data(bit level);
    vif.drive.dev_data_low = !level;
    glitch.near_edge(ps2_glitch::LINE_DATA, 0);
  endfunction

  // One byte. parity_fault sends the wrong parity for the device's sense;
  // stop_bit 0 and start_bit 1 make framing faults; stall_after k > 0 stops
  // clocking after pulse k for stall_us (0: longer than the timeout), the
  // clock released (high) or, with stall_low, held low from the pulse's
  // falling edge, then gives the byte up.
  // Waits while serve_host has the lines (a host transfer and its replies).
  task automatic send_frame(bit [7:0] data, bit parity_fault = 1'b0, bit stop_bit = 1'b1,
                            bit start_bit = 1'b0, int unsigned stall_after = 0,
                            bit stall_low = 1'b0, int unsigned stall_us = 0);
    acquire_lines();
    send_frame_locked(data, parity_fault, stop_bit, start_bit, stall_after, stall_low, stall_us);
    line_busy = 1'b0;
  endtask

  // A lone clock pulse with data high (a start bit read as 1), then nothing:
  // the clock is retested as after a stop bit and the byte given up.
  task automatic send_lone_pulse();
    acquire_lines();
    send_frame_locked(8'h00, .start_bit(1'b1), .lone_pulse(1'b1));
    line_busy = 1'b0;
  endtask

  // No wait between the test and the set: no other thread runs in between.
  task automatic acquire_lines();
    while (line_busy) begin
      wait_cycles(LOCK_POLL_CYCLES);
    end
    line_busy = 1'b1;
  endtask

  // send_frame with the lines already owned (also the replies to the host).
  task automatic send_frame_locked(bit [7:0] data, bit parity_fault = 1'b0, bit stop_bit = 1'b1,
                                   bit start_bit = 1'b0, int unsigned stall_after = 0,
                                   bit stall_low = 1'b0, int unsigned stall_us = 0,
                                   bit lone_pulse = 1'b0);
    bit [BITS_PER_FRAME-1:0] frame_bits;
    bit                      parity_bit;
    parity_bit = parity_of(data) ^ parity_fault;
    frame_bits = {stop_bit, parity_bit, data, start_bit};
    forever begin
      longint unsigned d5;
      longint unsigned gap_rest;
      bit              uncut;
      bit              aborted;
      attempts++;
      // Steps 1 to 4.
      wait_clock_high();
      wait_cycles(us(REF_WAIT_US));
      if (!vif.bus_clk) begin
        continue;
      end
      if (!vif.bus_data) begin
        // The host's request to send: its byte and the replies go first,
        // then this byte again from step 1, whole.
        receive_host();
        continue;
      end
      // Step 5: the set-up before the start bit keeps the gap after the
      // previous stop bit at 110 us or more.
      plan_timing();
      d5       = us(REF_SETUP_US);
      gap_rest = us(REF_GAP_US - REF_WAIT_US);
      if (last_after_stop + setup_cycles[0] + d5 < gap_rest) begin
        d5 = gap_rest - last_after_stop - setup_cycles[0];
      end
      // The fastest device drives the start bit straight after the 50 us.
      if (fast_timing) begin
        d5 = 0;
      end
      wait_cycles(d5);
      uncut   = 1'b1;
      aborted = 1'b0;
      for (int k = 0; k < BITS_PER_FRAME; k++) begin
        int unsigned     rise_before;
        int unsigned     settled_before;
        bit              resolve_here;
        longint unsigned resolve_wait;
        set_data(frame_bits[k]);
        glitch.near_edge(ps2_glitch::LINE_CLK, setup_cycles[k]);
        if (k == STOP_INDEX && start_bit == 1'b0) begin
          longint unsigned lead;
          lead = (setup_cycles[k] > WINDOW_LEAD_CYCLES) ? WINDOW_LEAD_CYCLES : setup_cycles[k] - 1;
          wait_cycles(setup_cycles[k] - lead);
          stop_resolved       = 1'b0;
          stop_uncut          = 1'b0;
          stop_event_expected = 1'b0;
          stop_measurable     = 1'b0;
          stop_window         = 1'b1;
          wait_cycles(lead);
        end else begin
          wait_cycles(setup_cycles[k]);
        end
        // Falling edge: real only if nothing held the line low before it.
        if (!vif.bus_clk) begin
          uncut = 1'b0;
        end
        rise_before           = vif.oe_rise_count;
        settled_before        = vif.settled_fall_count;
        vif.drive.dev_clk_low = 1'b1;
        pulse_now             = k + 1;
        if (k == 0 && uncut) begin
          start_falls++;
          last_start_fall_cycle = tb_cycle();
          if (last_clock_rise_cycle != 0 &&
              tb_cycle() - last_clock_rise_cycle < start_gap_min_cycles) begin
            start_gap_min_cycles = tb_cycle() - last_clock_rise_cycle;
          end
        end
        if (stall_after != 0 && k + 1 == stall_after && stall_low && k < STOP_INDEX) begin
          // The clock held low from this falling edge: a stall, then the
          // release of both lines ends the byte.
          stall(uncut, 1'b1, stall_us);
          pulse_now = 0;
          return;
        end
        glitch.near_edge(ps2_glitch::LINE_CLK, low_cycles[k]);
        resolve_here = (k == STOP_INDEX && start_bit == 1'b0) || (k == 0 && start_bit == 1'b1);
        if (resolve_here) begin
          resolve_pending = 1'b1;
          resolve_wait    = resolve_delay();
          wait_cycles(resolve_wait);
          if (uncut && vif.oe_rise_count != rise_before) begin
            // A hold this close to the edge may or may not have let the
            // receiver take it; the tests never place one here.
            ambiguous_holds++;
            ps2_tb_log::error($sformatf(
                              "device: clock hold began within %0d cycles of pulse %0d's falling edge",
                              resolve_wait,
                              k + 1
                              ));
            uncut = 1'b0;
          end
          if (k == 0) begin
            if (uncut) begin
              start_errors++;
              model.start_error();
            end
          end else begin
            resolve_stop(uncut, settled_before, data, parity_bit, stop_bit);
          end
          resolve_pending = 1'b0;
          wait_cycles(low_cycles[k] - resolve_wait);
        end else begin
          wait_cycles(low_cycles[k]);
        end
        // A hold during the low phase cuts the frame (edges 1 .. 10).
        if (k < STOP_INDEX && vif.oe_rise_count != rise_before) begin
          uncut = 1'b0;
        end
        vif.drive.dev_clk_low = 1'b0;
        last_clock_rise_cycle = tb_cycle();
        if (k == STOP_INDEX) begin
          last_stop_rise_cycle = tb_cycle();
        end
        if (k == STOP_INDEX && uncut && start_bit == 1'b0 && vif.trace_enable) begin
          traced_bytes.push_back(data);
        end
        glitch.near_edge(ps2_glitch::LINE_CLK, 0);
        // A lone pulse is the attempt's last: retested as after a stop bit.
        wait_cycles(lone_pulse ? after_cycles[STOP_INDEX] : after_cycles[k]);
        // Steps 6 and 9: a low clock here means the host holds it: resend.
        if (!vif.bus_clk) begin
          aborts++;
          // A byte already taken whole, resent: a duplicate (flow tests).
          if (k == STOP_INDEX && start_bit == 1'b0 && stop_uncut) post_stop_resends++;
          aborted = 1'b1;
          break;
        end
        if (lone_pulse) begin
          last_after_stop = after_cycles[STOP_INDEX];
          bytes_done++;
          pulse_now = 0;
          return;
        end
        if (stall_after != 0 && k + 1 == stall_after) begin
          stall(uncut, 1'b0, stall_us);
          pulse_now = 0;
          return;
        end
      end
      pulse_now = 0;
      if (aborted) begin
        continue;
      end
      vif.drive.dev_data_low = 1'b0;
      last_after_stop        = after_cycles[STOP_INDEX];
      bytes_done++;
      responder.note_sent(data);
      return;
    end
  endtask

  // The stop edge of an attempt: report the frame to the model if all 11
  // falling edges reached the host.
  function void resolve_stop(bit uncut, int unsigned settled_before, bit [7:0] data, bit parity_bit,
                             bit stop_bit);
    int unsigned pending_before;
    int unsigned drops_before;
    stop_uncut = uncut && !vif.clk_oe;
    if (stop_uncut) begin
      if (vif.settled_fall_count != settled_before + 1) begin
        ps2_tb_log::error($sformatf(
                          "device: %0d settled clock falls after the stop edge of %02h, expected 1",
                          vif.settled_fall_count - settled_before,
                          data
                          ));
      end
      stop_settled_cycle = vif.last_settled_fall_cycle;
      stop_glitch_len    = vif.glitch_len_active;
      pending_before     = model.pending();
      drops_before       = model.drops;
      model.frame_received(data, parity_bit, stop_bit);
      frames_received++;
      stop_event_expected = model.pending() > pending_before || model.drops > drops_before;
      stop_measurable     = pending_before == 0 && model.pending() == 1;
    end
    stop_resolved = 1'b1;
  endfunction

  // A frame that stops clocking for stall_us (0: 200 us past the timeout),
  // the clock released (high) or held low, then both lines released. A
  // released low clock is the byte's last rising edge: the clock is retested
  // after it as after a stop bit.
  task automatic stall(bit uncut, bit clock_low, int unsigned stall_us);
    if (uncut) begin
      timeouts++;
      model.timeout_error();
    end
    wait_cycles(us((stall_us != 0) ? stall_us : timeout_us + 200));
    vif.drive.dev_data_low = 1'b0;
    last_after_stop        = us(REF_AFTER_US);
    if (clock_low) begin
      vif.drive.dev_clk_low = 1'b0;
      last_clock_rise_cycle = tb_cycle();
      glitch.near_edge(ps2_glitch::LINE_CLK, 0);
      wait_cycles(after_cycles[STOP_INDEX]);
      last_after_stop = after_cycles[STOP_INDEX];
    end
    bytes_done++;
  endtask

  // ------------------------------------------------ host-to-device transfers

  static function tx_error_e expected_cause_of(host_rx_fault_e fault);
    case (fault)
      HOST_RX_NO_CLOCK: return TX_ERR_NO_CLOCK;
      HOST_RX_STALL:    return TX_ERR_TIMEOUT;
      HOST_RX_NACK:     return TX_ERR_NACK;
      default:          return TX_ERR_NONE;
    endcase
  endfunction

  // Clock phases of one host transfer: each period inside the knobs (clamped
  // to the protocol's 60 .. 100 us), low and high each 30 .. 50 us.
  function void plan_host_timing();
    int unsigned period_min_us;
    int unsigned period_max_us;
    period_min_us = (host_period_min_us < HOST_PERIOD_MIN_US) ? HOST_PERIOD_MIN_US :
        host_period_min_us;
    period_max_us = (host_period_max_us > HOST_PERIOD_MAX_US) ? HOST_PERIOD_MAX_US :
        host_period_max_us;
    if (period_min_us > HOST_PERIOD_MAX_US) begin
      period_min_us = HOST_PERIOD_MAX_US;
    end
    if (period_max_us < period_min_us) begin
      period_max_us = period_min_us;
    end
    for (int k = 0; k < HOST_CLOCKS; k++) begin
      longint unsigned period;
      longint unsigned low_min;
      longint unsigned low_max;
      period = $urandom_range(us(period_max_us), us(period_min_us));
      low_min = (period > us(PHASE_MIN_US + PHASE_MAX_US)) ? period - us(PHASE_MAX_US) :
        us(PHASE_MIN_US);
      low_max = (period < us(PHASE_MIN_US + PHASE_MAX_US)) ? period - us(PHASE_MIN_US) :
        us(PHASE_MAX_US);
      host_low_cycles[k] = $urandom_range(low_max, low_min);
      host_high_cycles[k] = period - host_low_cycles[k];
    end
  endfunction

  // Polls until the host releases data (at the end of its timer), up to
  // limit_us; a host that keeps it is an error.
  task automatic wait_host_release(int unsigned limit_us, string what);
    longint unsigned deadline;
    deadline = tb_cycle() + us(limit_us);
    while (!vif.bus_data && tb_cycle() < deadline) begin
      wait_cycles(us(RELEASE_POLL_US));
    end
    if (!vif.bus_data) begin
      ps2_tb_log::error($sformatf("device: host still holds data %0d us after %s", limit_us, what));
    end
  endtask

  // A stall: no clock for longer than the host's frame timer, then the byte
  // is given up. The host must release data by then; it may already have
  // started its next request (data low again, after a clock hold), so the
  // release is watched for during the whole stall.
  task automatic stall_host(int unsigned resets_before);
    longint unsigned stall_end;
    bit              released;
    stall_end = tb_cycle() + us(HOST_TX_FRAME_US + HOST_GIVE_UP_MARGIN_US);
    released  = 1'b0;
    while (tb_cycle() < stall_end) begin
      released |= vif.bus_data;
      wait_cycles(us(RELEASE_POLL_US));
    end
    released |= vif.bus_data;
    if (!released && vif.reset_count == resets_before) begin
      ps2_tb_log::error($sformatf(
                        "device: host still holds data %0d us after a stall (TX_FRAME_US %0d)",
                        HOST_TX_FRAME_US + HOST_GIVE_UP_MARGIN_US,
                        HOST_TX_FRAME_US
                        ));
    end
  endtask

  // The device clocks the host's frame: start bit read before fall 1, d0 ..
  // d7, parity and stop read in the high phase after rises 1 .. 10, the
  // acknowledge (data low) after the stop bit and before fall 11, data
  // released after rise 11. A fault changes what the device does.
  task automatic clock_host_frame(host_rx_fault_e fault, int unsigned resets_before,
                                  inout host_rx_t entry);
    bit              [HOST_CLOCKS-1:0] bits;
    longint unsigned                   first_wait;
    int unsigned                       stall_clocks;
    int unsigned                       delay_min_us;
    int unsigned                       delay_max_us;
    plan_host_timing();
    bits         = '0;
    stall_clocks = 0;
    if (fault == HOST_RX_STALL) begin
      stall_clocks = (stall_after_clocks < 1) ? 1 :
          (stall_after_clocks > HOST_CLOCKS - 1) ? HOST_CLOCKS - 1 : stall_after_clocks;
    end
    delay_min_us = (rts_delay_min_us > RTS_DELAY_MIN_US) ? rts_delay_min_us : RTS_DELAY_MIN_US;
    delay_max_us = (rts_delay_max_us > delay_min_us) ? rts_delay_max_us : delay_min_us;
    first_wait   = $urandom_range(us(delay_max_us), us(delay_min_us));
    glitch.near_edge(ps2_glitch::LINE_CLK, first_wait);
    wait_cycles(first_wait);
    if (vif.bus_data) begin
      if (vif.reset_count == resets_before) begin
        ps2_tb_log::error("device: the host released data before the first clock of its transfer");
      end
      return;
    end
    bits[0] = 1'b0;
    for (int k = 0; k < HOST_CLOCKS; k++) begin
      longint unsigned sample_wait;
      longint unsigned rest;
      vif.drive.dev_clk_low = 1'b1;
      glitch.near_edge(ps2_glitch::LINE_CLK, host_low_cycles[k]);
      // Next to the host's data change, a filter delay after the fall.
      glitch.near_edge(ps2_glitch::LINE_DATA, TB_SYNC_STAGES + vif.glitch_len_active + 2);
      wait_cycles(host_low_cycles[k]);
      vif.drive.dev_clk_low = 1'b0;
      if (k == HOST_CLOCKS - 1) begin
        wait_cycles($urandom_range(us(ACK_RELEASE_MAX_US), 1));
        vif.drive.dev_data_low = 1'b0;
        glitch.near_edge(ps2_glitch::LINE_DATA, 0);
        entry.complete = 1'b1;
        break;
      end
      sample_wait = $urandom_range(host_high_cycles[k] / 2, 1);
      glitch.near_edge(ps2_glitch::LINE_CLK, host_high_cycles[k]);
      wait_cycles(sample_wait);
      if (vif.reset_count != resets_before) begin
        // A reset released the block's lines: the transfer is over.
        vif.drive.dev_data_low = 1'b0;
        return;
      end
      if (!vif.bus_clk) begin
        vif.drive.dev_data_low = 1'b0;
        ps2_tb_log::error(
          $sformatf("device: the host held the clock after %0d clocks of its transfer", k + 1));
        return;
      end
      bits[k+1] = vif.bus_data;
      rest      = host_high_cycles[k] - sample_wait;
      if (k == HOST_CLOCKS - 2) begin
        entry.data      = bits[8:1];
        entry.parity_ok = ^bits[9:1];
        entry.stop_ok   = bits[10];
        if (fault == HOST_RX_OK) begin
          longint unsigned ack_wait;
          ack_wait = $urandom_range(rest - us(EDGE_MARGIN_US), 0);
          wait_cycles(ack_wait);
          vif.drive.dev_data_low = 1'b1;
          glitch.near_edge(ps2_glitch::LINE_DATA, 0);
          rest -= ack_wait;
        end
      end
      if (k + 1 == stall_clocks) begin
        stall_host(resets_before);
        entry.data = bits[8:1];
        return;
      end
      wait_cycles(rest);
    end
    if (!entry.stop_ok) begin
      ps2_tb_log::error($sformatf("device: stop bit of host byte %02h sampled 0", entry.data));
    end
    if (!entry.parity_ok) begin
      ps2_tb_log::error($sformatf("device: host byte %02h sent with even parity", entry.data));
    end
    wait_cycles(LINE_SETTLE_CYCLES);
    if ((!vif.bus_clk || !vif.bus_data) && vif.reset_count == resets_before) begin
      ps2_tb_log::error($sformatf(
                        "device: lines not released after the transfer of %02h: clock %b data %b",
                        entry.data,
                        vif.bus_clk,
                        vif.bus_data
                        ));
    end
  endtask

  // The host changes data only while the clock is low; the one exception is
  // its release when a transfer times out (no clock, or a stall).
  function void check_host_data_changes(host_rx_fault_e fault, bit reset_seen);
    int unsigned falls;
    int unsigned rises;
    int unsigned rises_allowed;
    falls           = vif.host_data_falls_clk_high - host_falls_seen;
    rises           = vif.host_data_rises_clk_high - host_rises_seen;
    host_falls_seen = vif.host_data_falls_clk_high;
    host_rises_seen = vif.host_data_rises_clk_high;
    rises_allowed   = (fault == HOST_RX_NO_CLOCK || fault == HOST_RX_STALL) ? 1 : 0;
    if (!reset_seen && (falls != 0 || rises > rises_allowed)) begin
      ps2_tb_log::error({
                        "device: host data changed with the clock high: ",
                        $sformatf("%0d falls, %0d rises (%0d allowed)", falls, rises, rises_allowed)
                        });
    end
  endfunction

  // A request to send seen (clock high, data low, lines owned): check the
  // hold before it, receive the byte under next_fault, log it, then send the
  // responder's replies as ordinary frames.
  task automatic receive_host();
    host_rx_t              entry;
    host_rx_fault_e        fault;
    int unsigned           resets_before;
    longint unsigned       hold_min_cycles;
    bit              [7:0] replies         [$];
    hold_min_cycles      = us(HOST_HOLD_MIN_US);
    fault                = next_fault;
    next_fault           = HOST_RX_OK;
    resets_before        = vif.reset_count;
    entry.data           = 8'h00;
    entry.complete       = 1'b0;
    entry.parity_ok      = 1'b0;
    entry.stop_ok        = 1'b0;
    entry.fault          = fault;
    entry.expected_cause = expected_cause_of(fault);
    entry.rts_cycle      = tb_cycle();
    entry.end_cycle      = 0;
    // The line monitor records a clock rise at the next pclk edge.
    wait_cycles(LINE_SETTLE_CYCLES);
    if (vif.bus_clk_low_cycles < hold_min_cycles) begin
      ps2_tb_log::error($sformatf(
                        "device: request to send after a %0d-cycle hold, minimum %0d",
                        vif.bus_clk_low_cycles,
                        hold_min_cycles
                        ));
    end
    glitch.transfer_window = host_glitch;
    if (fault == HOST_RX_NO_CLOCK) begin
      wait_host_release(HOST_TX_START_US + HOST_GIVE_UP_MARGIN_US,
                        "a request to send never clocked");
    end else begin
      clock_host_frame(fault, resets_before, entry);
    end
    vif.drive.dev_clk_low  = 1'b0;
    vif.drive.dev_data_low = 1'b0;
    glitch.transfer_window = 1'b0;
    entry.end_cycle        = tb_cycle();
    check_host_data_changes(fault, vif.reset_count != resets_before);
    host_rx_log.push_back(entry);
    host_transfers++;
    // The next byte needs no extra gap: the receiver re-arms on a high clock.
    last_after_stop = us(REF_GAP_US);
    if (fault != HOST_RX_OK || !entry.complete) begin
      return;
    end
    // A frame error counts as a bad byte (resend request).
    responder.host_byte(entry.data, entry.parity_ok && entry.stop_ok, replies);
    foreach (replies[i]) begin
      send_frame_locked(replies[i]);
    end
  endtask

  // Forever: while the device is not sending, watch for the host's request
  // to send and serve it. A request seen while a byte is being sent is
  // served by send_frame (step 4 of the send procedure).
  task automatic serve_host();
    forever begin
      wait_cycles(RTS_POLL_CYCLES);
      if (vif.bus_clk && !vif.bus_data && !line_busy) begin
        line_busy = 1'b1;
        receive_host();
        line_busy = 1'b0;
      end
    end
  endtask

  // Mouse: one movement packet, a frame per byte.
  task automatic send_packet(int dx, int dy, bit [2:0] buttons);
    bit [7:0] packet[$];
    ps2_responder::movement_packet(dx, dy, buttons, packet);
    foreach (packet[i]) begin
      send_frame(packet[i]);
    end
  endtask

  // Key actions in scan code set 2.
  task automatic press(bit [7:0] code, bit extended = 1'b0);
    if (extended) begin
      send_frame(8'hE0);
    end
    send_frame(code);
  endtask

  task automatic release_key(bit [7:0] code, bit extended = 1'b0);
    if (extended) begin
      send_frame(8'hE0);
    end
    send_frame(8'hF0);
    send_frame(code);
  endtask

  task automatic key_event(bit [7:0] code, bit extended = 1'b0);
    press(code, extended);
    release_key(code, extended);
  endtask

  task automatic idle_us(int unsigned microseconds);
    wait_cycles(us(microseconds));
  endtask
endclass

`endif
