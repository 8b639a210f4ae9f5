// PS/2 keyboard model: drives the open-drain lines and follows the device
// send procedure of the reference article (section 6): wait for clock high,
// wait 50 us, check clock and data, data set-up, clock pulse, retest the
// clock after each bit and after the stop bit, resend the whole byte when
// the host holds the clock. It tells the reference model what reached the
// host, and the reader when a stop edge is near.
`ifndef PS2_DEVICE_SVH
`define PS2_DEVICE_SVH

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
  // Cycles between the window opening and the stop edge (the reader wakes
  // at least every 400 cycles when idle).
  localparam int unsigned WINDOW_LEAD_CYCLES = 1200;

  virtual ps2_line_if       vif;
  ps2_ref_model             model;
  ps2_glitch                glitch;

  bit                       random_timing;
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
  longint unsigned          last_stop_rise_cycle;
  int unsigned              pulse_now;
  int unsigned              ambiguous_holds;

  // Bytes fully clocked inside the trace window, for the sigrok cross-check.
  bit                 [7:0] traced_bytes          [             $];

  function new(virtual ps2_line_if vif, ps2_ref_model model, ps2_glitch glitch);
    this.vif        = vif;
    this.model      = model;
    this.glitch     = glitch;
    random_timing   = 1'b0;
    parity_even     = 1'b0;
    timeout_us      = TB_TIMEOUT_US;
    last_after_stop = REF_AFTER_US * TB_CLK_MHZ;
    resolve_pending = 1'b0;
    stop_window     = 1'b0;
    frames_received = 0;
    attempts        = 0;
    aborts          = 0;
    start_errors    = 0;
    timeouts        = 0;
    bytes_done      = 0;
    start_falls     = 0;
    pulse_now       = 0;
    ambiguous_holds = 0;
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
  // clocking after pulse k for longer than the timeout, then gives the byte up.
  task automatic send_frame(bit [7:0] data, bit parity_fault = 1'b0, bit stop_bit = 1'b1,
                            bit start_bit = 1'b0, int unsigned stall_after = 0);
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
        ps2_tb_log::error("device: data line held low by the host before a byte");
        wait_cycles(us(REF_WAIT_US));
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
        if (k == STOP_INDEX) begin
          last_stop_rise_cycle = tb_cycle();
        end
        if (k == STOP_INDEX && uncut && start_bit == 1'b0 && vif.trace_enable) begin
          traced_bytes.push_back(data);
        end
        glitch.near_edge(ps2_glitch::LINE_CLK, 0);
        wait_cycles(after_cycles[k]);
        // Steps 6 and 9: a low clock here means the host holds it: resend.
        if (!vif.bus_clk) begin
          aborts++;
          aborted = 1'b1;
          break;
        end
        if (stall_after != 0 && k + 1 == stall_after) begin
          stall(uncut);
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

  // A frame that stops clocking: clock released (high) past the timeout.
  task automatic stall(bit uncut);
    if (uncut) begin
      timeouts++;
      model.timeout_error();
    end
    wait_cycles(us(timeout_us + 200));
    vif.drive.dev_data_low = 1'b0;
    last_after_stop        = us(REF_AFTER_US);
    bytes_done++;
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
