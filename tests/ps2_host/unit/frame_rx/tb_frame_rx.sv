// Unit test of ps2_host_frame_rx, driven with a line_status_t stream (a tick
// every tick_cycles cycles, filtered levels and edge strobes) and checked every
// cycle against frame_rx_model, plus directed expectations for each scenario,
// including the exact re-arm cycle and the exact end of the post-stop guard.
module tb_frame_rx;
  import ps2_host_pkg::*;

  `include "frame_rx_model.svh"

  localparam realtime CLK_HALF = 5ns;
  localparam longint WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned RANDOM_FRAMES_DEFAULT = 1500;
  localparam int unsigned TICK_CYCLES_DEFAULT = 5;
  localparam int unsigned SLOW_TIMEOUT_US = 1000;
  localparam int unsigned FAST_TIMEOUT_US = 30;
  // A timeout long enough that a stall with the clock high has passed
  // REARM_QUIET_US of high clock when it expires.
  localparam int unsigned LONG_STALL_US = 80;
  localparam int unsigned FRAME_BITS = 11;

  typedef enum int {
    OUT_NONE,
    OUT_GOOD,
    OUT_PARITY,
    OUT_STOP,
    OUT_START,
    OUT_TIMEOUT
  } outcome_e;

  typedef struct {
    longint     cycle;
    bit         error;
    ps2_cause_e cause;
    bit [7:0]   data;
  } observed_t;

  // Actions scheduled on the falling edge of frame edge hook_edge.
  typedef enum int {
    HOOK_NONE,
    HOOK_HOLD_REGS,
    HOOK_HOLD_TX,
    HOOK_DISABLE,
    HOOK_RESET
  } hook_e;

  logic                 pclk;
  logic                 presetn;
  line_status_t         line_status;
  logic                 regs_rx_enable;
  parity_sense_e        regs_rx_parity;
  logic          [15:0] regs_rx_timeout_us;
  logic                 regs_rx_inhibit;
  logic                 tx_rx_inhibit;
  rx_byte_t             rx_parser_byte;
  logic                 rx_regs_busy;
  logic                 rx_regs_boundary;
  logic                 rx_regs_guard;

  ps2_host_frame_rx u_dut (
    .pclk                (pclk),
    .presetn             (presetn),
    .frontend_line_status(line_status),
    .regs_rx_enable      (regs_rx_enable),
    .regs_rx_parity      (regs_rx_parity),
    .regs_rx_timeout_us  (regs_rx_timeout_us),
    .regs_rx_inhibit     (regs_rx_inhibit),
    .tx_rx_inhibit       (tx_rx_inhibit),
    .rx_parser_byte      (rx_parser_byte),
    .rx_regs_busy        (rx_regs_busy),
    .rx_regs_boundary    (rx_regs_boundary),
    .rx_regs_guard       (rx_regs_guard)
  );

  frame_rx_model        model;
  observed_t            observed           [$];
  int unsigned          errors;
  longint               checks;
  longint               cycle_now;
  longint               last_fall_cycle;
  longint               last_rise_cycle;
  // Start edge of the current frame (per the model) and the timeout it loaded.
  longint               frame_start_cycle;
  int unsigned          frame_timeout_us;
  int unsigned          tick_cycles;
  int unsigned          random_frames;
  int unsigned          outcome_count      [6];
  int unsigned          directed_count;

  // Values for the next cycle, applied after a falling clock edge.
  bit                   next_clk;
  bit                   next_data;
  bit                   next_enable;
  parity_sense_e        next_parity;
  bit            [15:0] next_timeout;
  bit                   next_hold_regs;
  bit                   next_hold_tx;

  // Edge hook: on the fall of frame edge hook_edge, hook_delay cycles later,
  // apply hook_kind for hook_cycles cycles.
  int unsigned          falls_seen;
  int unsigned          hook_edge;
  int unsigned          hook_delay;
  int unsigned          hook_cycles;
  hook_e                hook_kind;
  longint               hook_start;
  bit                   hook_line_low;

  // Guard monitor: rises and falls of rx_regs_guard as sampled at the clock
  // edges, and a rise waiting for the byte strobe that must follow it.
  bit                   guard_prev;
  bit                   guard_rise_pending;
  int unsigned          guard_rises;
  longint               guard_last_rise;
  longint               guard_last_fall;

  function automatic bit pass(bit ok);
    checks++;
    if (!ok) errors++;
    return ok;
  endfunction

  function automatic outcome_e outcome_of(bit error, ps2_cause_e cause);
    if (!error) return OUT_GOOD;
    case (cause)
      CAUSE_PARITY:  return OUT_PARITY;
      CAUSE_STOP:    return OUT_STOP;
      CAUSE_TIMEOUT: return OUT_TIMEOUT;
      default:       return OUT_START;
    endcase
  endfunction

  function automatic bit tick_at(longint cycle);
    return (cycle % tick_cycles) == 0;
  endfunction

  // The tick that expires a frame started in cycle start_cycle: the count is
  // loaded with timeout_us at the start edge, so the (timeout_us + 1)-th tick
  // after that cycle finds it at 0.
  function automatic longint expiring_tick(longint start_cycle, int unsigned timeout_us);
    return (start_cycle / tick_cycles + 1) * tick_cycles + longint'(timeout_us) * tick_cycles;
  endfunction

  // The first tick at or after cycle.
  function automatic longint tick_at_or_after(longint cycle);
    return (cycle + tick_cycles - 1) / tick_cycles * tick_cycles;
  endfunction

  // The count-th tick strictly after cycle.
  function automatic longint tick_after(longint cycle, int unsigned count);
    return (cycle / tick_cycles + count) * tick_cycles;
  endfunction

  // The tick that ends a guard on a high clock that rose in cycle rise and is
  // low again from cycle fall (-1: stays high), or -1 if it does not end it.
  // The quiet count is loaded while the clock is low and counts one tick of
  // high clock per tick from the rise on, so the (POST_STOP_US + 1)-th tick at
  // or after the rise finds it at LINE_QUIET_US - POST_STOP_US, as long as the
  // clock was high in every cycle before that tick.
  function automatic longint quiet_end_tick(longint rise, longint fall);
    longint candidate;
    candidate = tick_at_or_after(rise) + longint'(POST_STOP_US) * tick_cycles;
    if (fall >= 0 && fall < candidate) return -1;
    return candidate;
  endfunction

  function automatic bit ends_frame(bit error, ps2_cause_e cause);
    return !error || cause == CAUSE_PARITY || cause == CAUSE_STOP;
  endfunction

  // ----------------------------------------------------------------- clock
  initial begin
    pclk = 1'b0;
    forever #(CLK_HALF) pclk = ~pclk;
  end

  always @(posedge pclk) begin
    if (cycle_now > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle_now);
      $fatal(1, "watchdog");
    end
  end

  // ------------------------------------------------------ model and checks
  // At each rising edge: compare the outputs of the cycle just ended (cycle
  // cycle_now) with the model, then step the model with the sampled inputs.
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model.reset();
      guard_prev         = 1'b0;
      guard_rise_pending = 1'b0;
    end else begin
      check_guard();
      if (!pass(rx_parser_byte.valid === model.byte_q.valid)) begin
        $display("%t ERROR: cycle %0d valid expected %0d seen %0d (model state %s)", $realtime,
                 cycle_now, model.byte_q.valid, rx_parser_byte.valid, model.state_q.name());
      end
      if (model.byte_q.valid && rx_parser_byte.valid) begin
        if (!pass(
            rx_parser_byte.error === model.byte_q.error &&
                  rx_parser_byte.data === model.byte_q.data &&
                  (!model.byte_q.error || rx_parser_byte.cause === model.byte_q.cause)
          )) begin
          $display(
            "%t ERROR: cycle %0d byte expected error %0d cause %s data %02h, seen error %0d cause %s data %02h",
            $realtime, cycle_now, model.byte_q.error, model.byte_q.cause.name(), model.byte_q.data,
            rx_parser_byte.error, rx_parser_byte.cause.name(), rx_parser_byte.data);
        end
      end
      if (!pass(rx_regs_busy === model.busy())) begin
        $display("%t ERROR: cycle %0d rx_regs_busy expected %0d seen %0d", $realtime, cycle_now,
                 model.busy(), rx_regs_busy);
      end
      if (!pass(rx_regs_boundary === model.boundary())) begin
        $display(
          "%t ERROR: cycle %0d rx_regs_boundary expected %0d seen %0d (model quiet count %0d state %s)",
          $realtime, cycle_now, model.boundary(), rx_regs_boundary, model.quiet_q,
          model.state_q.name());
      end
      if (!pass(u_dut.state_q === model.state_q)) begin
        $display("%t ERROR: cycle %0d state expected %s seen %s", $realtime, cycle_now,
                 model.state_q.name(), u_dut.state_q.name());
      end
      if (rx_parser_byte.valid === 1'b1) begin
        observed.push_back('{cycle: cycle_now, error: rx_parser_byte.error,
                           cause: rx_parser_byte.cause, data: rx_parser_byte.data});
        outcome_count[int'(outcome_of(rx_parser_byte.error, rx_parser_byte.cause))]++;
        if ($test$plusargs("trace")) begin
          $display("%t cycle %0d strobe error %0d cause %s data %02h", $realtime, cycle_now,
                   rx_parser_byte.error, rx_parser_byte.cause.name(), rx_parser_byte.data);
        end
        // Latency share of the receiver: one cycle after the deciding edge, or
        // after the expiring tick for a timeout, whether or not a mid-frame
        // edge fell on that tick.
        if (rx_parser_byte.error && rx_parser_byte.cause == CAUSE_TIMEOUT) begin
          if (!pass(cycle_now == expiring_tick(frame_start_cycle, frame_timeout_us) + 1)) begin
            $display(
              "%t ERROR: cycle %0d TIMEOUT strobe, expected at cycle %0d (start edge %0d, %0d us, expiring tick + 1)",
              $realtime, cycle_now, expiring_tick(frame_start_cycle, frame_timeout_us) + 1,
              frame_start_cycle, frame_timeout_us);
          end
        end else if (!pass(last_fall_cycle == cycle_now - 1)) begin
          $display("%t ERROR: cycle %0d strobe %0d cycles after the last clk_fall, expected 1",
                   $realtime, cycle_now, cycle_now - last_fall_cycle);
        end
      end
      if (model.state_q == RX_IDLE && line_status.clk_fall && !line_status.data_level &&
          regs_rx_enable && !regs_rx_inhibit && !tx_rx_inhibit) begin
        frame_start_cycle = cycle_now;
        frame_timeout_us  = regs_rx_timeout_us;
      end
      model.step(line_status, regs_rx_enable, regs_rx_parity, regs_rx_timeout_us,
                 regs_rx_inhibit || tx_rx_inhibit);
    end
  end

  // The guard of the cycle just ended against the model (before its step),
  // and two properties that need no model: never together with the boundary,
  // and a rise only in a stop edge's cycle, that is, the cycle before the
  // strobe of a good byte, PARITY or STOP, which in turn always has the guard.
  function automatic void check_guard();
    bit expected;
    expected = model.guard(line_status, regs_rx_enable, regs_rx_inhibit || tx_rx_inhibit);
    if (!pass(rx_regs_guard === expected)) begin
      $display(
        "%t ERROR: cycle %0d rx_regs_guard expected %0d seen %0d (model guard_q %0d count %0d quiet %0d state %s)",
        $realtime, cycle_now, expected, rx_regs_guard, model.guard_q, model.guard_count_q,
        model.quiet_q, model.state_q.name());
    end
    if (!pass(u_dut.guard_q === model.guard_q)) begin
      $display("%t ERROR: cycle %0d guard_q expected %0d seen %0d", $realtime, cycle_now,
               model.guard_q, u_dut.guard_q);
    end
    if (!pass(!(rx_regs_guard === 1'b1 && rx_regs_boundary === 1'b1))) begin
      $display("%t ERROR: cycle %0d rx_regs_guard and rx_regs_boundary both high", $realtime,
               cycle_now);
    end
    if (guard_rise_pending) begin
      guard_rise_pending = 1'b0;
      if (!pass(
          rx_parser_byte.valid === 1'b1 && ends_frame(rx_parser_byte.error, rx_parser_byte.cause)
        )) begin
        $display("%t ERROR: cycle %0d guard rose in cycle %0d without a stop edge (no byte strobe)",
                 $realtime, cycle_now, cycle_now - 1);
      end
    end
    if (rx_parser_byte.valid === 1'b1 && ends_frame(
        rx_parser_byte.error, rx_parser_byte.cause
      )) begin
      if (!pass(guard_prev)) begin
        $display("%t ERROR: cycle %0d byte strobe, but no guard in the stop edge's cycle",
                 $realtime, cycle_now);
      end
    end
    if (rx_regs_guard === 1'b1 && !guard_prev) begin
      guard_rises++;
      guard_last_rise    = cycle_now;
      guard_rise_pending = 1'b1;
    end
    if (rx_regs_guard !== 1'b1 && guard_prev) guard_last_fall = cycle_now;
    guard_prev = (rx_regs_guard === 1'b1);
  endfunction

  // Reset values, sampled at clock edges inside reset.
  always @(posedge pclk) begin
    if (!presetn) begin
      if (!pass(
          rx_parser_byte.valid === 1'b0 && rx_regs_busy === 1'b0 &&
                rx_regs_boundary === model.boundary() && u_dut.state_q === RX_OFF &&
                rx_regs_guard === 1'b0 && u_dut.guard_q === 1'b0
        )) begin
        $display(
          "%t ERROR: in reset valid %0d busy %0d boundary %0d state %s guard %0d guard_q %0d, expected 0 0 %0d RX_OFF 0 0",
          $realtime, rx_parser_byte.valid, rx_regs_busy, rx_regs_boundary, u_dut.state_q.name(),
          rx_regs_guard, u_dut.guard_q, model.boundary());
      end
    end
  end

  // ------------------------------------------------------------- stimulus
  // Advances count cycles; each cycle applies the next_* values after the
  // falling clock edge, derives the strobes from the level change and runs
  // the edge hook.
  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      @(negedge pclk);
      cycle_now++;
      line_status.us_tick    = tick_at(cycle_now);
      line_status.clk_fall   = line_status.clk_level && !next_clk;
      line_status.clk_rise   = !line_status.clk_level && next_clk;
      line_status.clk_level  = next_clk;
      line_status.data_level = next_data;
      if (line_status.clk_fall) begin
        last_fall_cycle = cycle_now;
        falls_seen++;
        if (hook_kind != HOOK_NONE && falls_seen == hook_edge) hook_start = cycle_now + hook_delay;
      end
      if (line_status.clk_rise) last_rise_cycle = cycle_now;
      if (hook_kind != HOOK_NONE && hook_start >= 0) begin
        if (cycle_now == hook_start) begin
          case (hook_kind)
            HOOK_HOLD_REGS: next_hold_regs = 1'b1;
            HOOK_HOLD_TX:   next_hold_tx = 1'b1;
            HOOK_DISABLE:   next_enable = 1'b0;
            default: begin
              fork
                begin
                  #(1ns * $urandom_range(1, 4));
                  presetn = 1'b0;
                end
              join_none
            end
          endcase
        end else if (cycle_now == hook_start + hook_cycles) begin
          next_hold_regs = 1'b0;
          next_hold_tx   = 1'b0;
          next_enable    = 1'b1;
          presetn        = 1'b1;
          hook_kind      = HOOK_NONE;
          hook_start     = -1;
        end
      end
      regs_rx_enable     = next_enable;
      regs_rx_parity     = next_parity;
      regs_rx_timeout_us = next_timeout;
      regs_rx_inhibit    = next_hold_regs;
      tx_rx_inhibit      = next_hold_tx;
    end
  endtask

  function automatic int unsigned us(int unsigned microseconds);
    return microseconds * tick_cycles;
  endfunction

  function automatic bit parity_for(parity_sense_e sense, bit [7:0] data);
    // The parity bit that makes the frame good in this sense (odd for ignore).
    return (sense == PARITY_EVEN) ? ^data : !(^data);
  endfunction

  function automatic bit [10:0] frame_bits(bit start, bit [7:0] data, bit parity, bit stop);
    return {stop, parity, data, start};
  endfunction

  // Sends the first bit_count bits of a frame with the given phases in
  // cycles: data set-up before each fall, clock low, clock high after the
  // rise. Ends with the clock high and data released.
  task automatic send_bits(bit [10:0] bits, int unsigned bit_count, int unsigned setup_cycles,
                           int unsigned low_cycles, int unsigned high_cycles);
    for (int index = 0; index < bit_count; index++) begin
      next_data = bits[index];
      run_cycles(setup_cycles);
      next_clk = 1'b0;
      run_cycles(low_cycles);
      next_clk = 1'b1;
      run_cycles(high_cycles);
    end
    next_data = 1'b1;
  endtask

  // The reference article's timing (section 6): 20 us set-up, 40 us low,
  // 20 us high after the rise.
  task automatic send_reference(bit [10:0] bits, int unsigned bit_count = FRAME_BITS);
    send_bits(bits, bit_count, us(20), us(40), us(20));
  endtask

  task automatic idle_us(int unsigned microseconds);
    next_clk  = 1'b1;
    next_data = 1'b1;
    run_cycles(us(microseconds));
  endtask

  // Checks the events observed since mark: none, or exactly one of the kind.
  task automatic expect_outcome(int unsigned mark, outcome_e kind, bit [7:0] data, string what);
    directed_count++;
    if (kind == OUT_NONE) begin
      if (!pass(observed.size() == mark)) begin
        $display("%t ERROR: %s: expected no strobe, seen %0d (first cycle %0d %s data %02h)",
                 $realtime, what, observed.size() - mark, observed[mark].cycle, outcome_of(
                 observed[mark].error, observed[mark].cause).name(), observed[mark].data);
      end
    end else if (!pass(observed.size() == mark + 1)) begin
      $display("%t ERROR: %s: expected one %s strobe, seen %0d", $realtime, what, kind.name(),
               observed.size() - mark);
    end else begin
      if (!pass(
          outcome_of(
            observed[mark].error,
            observed[mark].cause) == kind &&
                observed[mark].data == ((kind == OUT_START || kind == OUT_TIMEOUT) ? 8'h00 : data)
        )) begin
        $display("%t ERROR: %s: expected %s data %02h, seen %s data %02h", $realtime, what,
                 kind.name(), data, outcome_of(observed[mark].error, observed[mark].cause).name(),
                 observed[mark].data);
      end
    end
  endtask

  task automatic apply_reset(int unsigned reset_cycles);
    @(negedge pclk);
    presetn = 1'b0;
    run_cycles(reset_cycles);
    presetn = 1'b1;
  endtask

  // Waits for the quiet time with the clock high and the receiver armed.
  task automatic wait_armed();
    idle_us(LINE_QUIET_US + 5);
  endtask

  // ------------------------------------------------------------ scenarios
  task automatic outcomes_all_senses();
    parity_sense_e       senses[3] = '{PARITY_ODD, PARITY_EVEN, PARITY_IGNORE};
    bit            [7:0] bytes [4] = '{8'h1C, 8'h00, 8'hFF, 8'hE0};
    int unsigned         mark;
    foreach (senses[sense_index]) begin
      parity_sense_e sense;
      sense        = senses[sense_index];
      next_parity  = sense;
      next_timeout = 16'(SLOW_TIMEOUT_US);
      idle_us(10);
      wait_armed();
      foreach (bytes[byte_index]) begin
        bit [7:0] data;
        bit       good_parity;
        data        = bytes[byte_index] ^ 8'($urandom_range(0, 1) * $urandom);
        good_parity = parity_for(sense, data);
        mark        = observed.size();
        send_reference(frame_bits(1'b0, data, good_parity, 1'b1));
        idle_us(30);
        expect_outcome(mark, OUT_GOOD, data, $sformatf("%s good byte", sense.name()));
        mark = observed.size();
        send_reference(frame_bits(1'b0, data, !good_parity, 1'b1));
        idle_us(30);
        expect_outcome(mark, (sense == PARITY_IGNORE) ? OUT_GOOD : OUT_PARITY, data, $sformatf(
                       "%s wrong parity", sense.name()));
        // A parity error keeps the alignment: the next frame after a short gap
        // is received.
        mark = observed.size();
        send_reference(frame_bits(1'b0, data ^ 8'h5A, parity_for(sense, data ^ 8'h5A), 1'b1));
        idle_us(5);
        expect_outcome(mark, OUT_GOOD, data ^ 8'h5A, $sformatf("%s byte after parity", sense.name()
                       ));
        mark = observed.size();
        send_reference(frame_bits(1'b0, data, good_parity, 1'b0));
        idle_us(100);
        expect_outcome(mark, OUT_STOP, data, $sformatf("%s stop bit 0", sense.name()));
        mark = observed.size();
        send_reference(frame_bits(1'b0, data, !good_parity, 1'b0));
        idle_us(100);
        expect_outcome(mark, OUT_STOP, data, $sformatf("%s stop and parity wrong", sense.name()));
        mark = observed.size();
        send_reference(frame_bits(1'b1, data, good_parity, 1'b1));
        idle_us(100);
        expect_outcome(mark, OUT_START, 8'h00, $sformatf("%s start bit 1", sense.name()));
        mark = observed.size();
        send_reference(frame_bits(1'b0, data, good_parity, 1'b1), 1 + byte_index * 3);
        idle_us(SLOW_TIMEOUT_US + 100);
        expect_outcome(mark, OUT_TIMEOUT, 8'h00, $sformatf("%s stalled frame", sense.name()));
      end
    end
    next_parity = PARITY_ODD;
  endtask

  // Fast frame whose stop edge falls at an exact cycle relative to the tick
  // that expires the timeout: offsets relative to the (T+1)-th tick after the
  // start edge; the frame is good up to and including that tick.
  task automatic timeout_limit(int offset);
    longint            start_cycle;
    longint            expiry;
    longint            stop_cycle;
    int unsigned       mark;
    bit          [7:0] data;
    data         = 8'($urandom);
    next_timeout = 16'(FAST_TIMEOUT_US);
    next_parity  = PARITY_ODD;
    wait_armed();
    mark      = observed.size();
    // Start edge.
    next_data = 1'b0;
    run_cycles(3);
    next_clk = 1'b0;
    run_cycles(1);
    start_cycle = cycle_now;
    run_cycles(2);
    next_clk = 1'b1;
    run_cycles(2);
    // Edges 2 .. 10, two cycles low and two high each.
    send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1) >> 1, 9, 1, 2, 2);
    expiry     = expiring_tick(start_cycle, FAST_TIMEOUT_US);
    stop_cycle = expiry + offset;
    next_data  = 1'b1;
    if (!pass(cycle_now < stop_cycle - 1)) begin
      $display("%t ERROR: timeout test set-up: cycle %0d past the stop edge %0d", $realtime,
               cycle_now, stop_cycle);
    end
    run_cycles(int'(stop_cycle - 1 - cycle_now));
    next_clk = 1'b0;
    run_cycles(1);
    run_cycles(2);
    next_clk = 1'b1;
    run_cycles(5);
    expect_outcome(
      mark, (offset <= 0) ? OUT_GOOD : OUT_TIMEOUT, data, $sformatf(
      "stop edge %0d cycles from the expiring tick (T = %0d us)", offset, FAST_TIMEOUT_US));
    if (observed.size() > mark) begin
      // The specification's bounds: never timed out within TIMEOUT_US of the
      // start edge; discarded no later than TIMEOUT_US + 1 us after it.
      if (offset > 0) begin
        if (!pass(
            observed[mark].cycle > start_cycle + us(
              FAST_TIMEOUT_US
            ) && observed[mark].cycle <= start_cycle + us(
              FAST_TIMEOUT_US + 1) + 1
          )) begin
          $display("%t ERROR: TIMEOUT strobe at cycle %0d, start edge %0d: outside (T, T + 1 us]",
                   $realtime, observed[mark].cycle, start_cycle);
        end
      end
    end
    idle_us(100);
  endtask

  // Edge edge_index (2 .. 11) falls in the cycle of the tick that finds the
  // timeout count at 0. The stop edge completes the frame: the byte, one cycle
  // later. Any earlier edge loses to the timeout: TIMEOUT one cycle after that
  // tick, and the rest of the frame, sent at once, is ignored until the line
  // is quiet. Only the stop edge raises the guard, in the expiring cycle.
  task automatic timeout_edge_on_expiry(int unsigned edge_index);
    longint             start_cycle;
    longint             expiry;
    int unsigned        mark;
    int unsigned        rises_mark;
    bit          [ 7:0] data;
    bit          [10:0] bits;
    bit                 stop_edge;
    stop_edge    = (edge_index == FRAME_BITS);
    data         = 8'($urandom);
    bits         = frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1);
    next_timeout = 16'(FAST_TIMEOUT_US);
    wait_armed();
    mark       = observed.size();
    rises_mark = guard_rises;
    next_data  = 1'b0;
    run_cycles(3);
    next_clk = 1'b0;
    run_cycles(1);
    start_cycle = cycle_now;
    run_cycles(2);
    next_clk = 1'b1;
    run_cycles(2);
    send_bits(bits >> 1, edge_index - 2, 1, 2, 2);
    expiry    = expiring_tick(start_cycle, FAST_TIMEOUT_US);
    next_data = bits[edge_index-1];
    run_cycles(int'(expiry - 1 - cycle_now));
    next_clk = 1'b0;
    run_cycles(1);
    if (!pass(tick_at(cycle_now) && cycle_now == expiry && last_fall_cycle == expiry)) begin
      $display("%t ERROR: expiry test set-up: edge %0d at cycle %0d, expiring tick %0d", $realtime,
               edge_index, last_fall_cycle, expiry);
    end
    run_cycles(1);
    next_clk = 1'b1;
    run_cycles(2);
    if (!stop_edge) begin
      send_bits(bits >> edge_index, FRAME_BITS - edge_index, 1, 2, 2);
    end
    run_cycles(us(3));
    expect_outcome(mark, stop_edge ? OUT_GOOD : OUT_TIMEOUT, data, $sformatf(
                   "edge %0d on the expiring tick (cycle %0d)", edge_index, expiry));
    if (observed.size() > mark) begin
      if (!pass(observed[mark].cycle == expiry + 1)) begin
        $display(
          "%t ERROR: edge %0d fell on the expiring tick (cycle %0d): %s strobe expected at cycle %0d, seen %0d",
          $realtime, edge_index, expiry, stop_edge ? "byte" : "TIMEOUT", expiry + 1,
          observed[mark].cycle);
      end
    end
    idle_us(100);
    expect_outcome(mark, stop_edge ? OUT_GOOD : OUT_TIMEOUT, data, $sformatf(
                   "edge %0d on the expiring tick, after the quiet re-arm", edge_index));
    if (!pass(
        guard_rises == rises_mark + (stop_edge ? 1 : 0) && (!stop_edge || guard_last_rise == expiry)
      )) begin
      $display(
        "%t ERROR: edge %0d on the expiring tick (cycle %0d): %0d guard rises, last at cycle %0d; expected %0d",
        $realtime, edge_index, expiry, guard_rises - rises_mark, guard_last_rise,
        stop_edge ? 1 : 0);
    end
  endtask

  // The clock stuck after edge edge_count (low: in that bit's low phase;
  // high: after its rise): TIMEOUT, no boundary while it stays low, then
  // re-arming REARM_QUIET_US after it is released.
  task automatic stuck_clock(int unsigned edge_count, bit stuck_level);
    int unsigned        mark;
    bit          [ 7:0] data;
    bit          [10:0] bits;
    data         = 8'($urandom);
    bits         = frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1);
    next_timeout = 16'(FAST_TIMEOUT_US);
    wait_armed();
    mark = observed.size();
    if (stuck_level) begin
      send_bits(bits, edge_count, us(1), us(1), us(1));
    end else begin
      send_bits(bits, edge_count - 1, us(1), us(1), us(1));
      next_data = bits[edge_count-1];
      run_cycles(us(1));
      next_clk = 1'b0;
    end
    run_cycles(us(FAST_TIMEOUT_US + 3));
    expect_outcome(mark, OUT_TIMEOUT, 8'h00, $sformatf(
                   "clock stuck %0d after %0d edges", stuck_level, edge_count));
    run_cycles(us(200));
    if (!pass(rx_regs_boundary === stuck_level)) begin
      $display("%t ERROR: clock stuck %0d for 200 us after the timeout: boundary %0d", $realtime,
               stuck_level, rx_regs_boundary);
    end
    next_clk = 1'b1;
    mark     = observed.size();
    wait_armed();
    next_timeout = 16'(SLOW_TIMEOUT_US);
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    idle_us(20);
    expect_outcome(mark, OUT_GOOD, data, "frame after the stuck clock");
  endtask

  // ------------------------------------------------ re-arm after an error
  // The quiet count is loaded while the clock is low (and by reset) and
  // counts each tick of high clock from the rise, or from the first cycle out
  // of reset (cycle count_from). The REARM_QUIET_US-th tick at or after that
  // cycle leaves it at LINE_QUIET_US - REARM_QUIET_US, RX_WAIT_QUIET sees it
  // in the next cycle and the state is RX_IDLE one cycle later; a clock that
  // has been high that long when the state is entered (cycle entry) arms it
  // in the next cycle. Returns the first armed cycle.
  function automatic longint armed_cycle(longint count_from, longint entry);
    longint rearm_tick;
    rearm_tick = tick_at_or_after(count_from) + longint'(REARM_QUIET_US - 1) * tick_cycles;
    return (rearm_tick + 2 > entry + 1) ? rearm_tick + 2 : entry + 1;
  endfunction

  // The first cycle of the boundary on the same high clock, outside RX_FRAME:
  // the LINE_QUIET_US-th tick leaves the count at 0.
  function automatic longint boundary_cycle(longint count_from);
    return tick_at_or_after(count_from) + longint'(LINE_QUIET_US - 1) * tick_cycles + 1;
  endfunction

  function automatic string wait_quiet_cause(outcome_e cause, bit stall_high);
    if (cause == OUT_NONE) return "reset";
    if (cause != OUT_TIMEOUT) return cause.name();
    return stall_high ? "OUT_TIMEOUT (clock held high)" : "OUT_TIMEOUT (clock held low)";
  endfunction

  // Takes the armed receiver into RX_WAIT_QUIET: a STOP or a START error at
  // the reference timing, a TIMEOUT with the clock stalled after edge 4 (low
  // until 3 us past the timeout, or high), or (OUT_NONE) a reset with the
  // clock high. Returns the events seen before it (mark), the cycle from
  // which the clock stays high and the first cycle in RX_WAIT_QUIET (the
  // error strobe's). Returns with the clock high and data released; for a
  // stall held high, a few cycles before the expiring tick.
  task automatic enter_wait_quiet(outcome_e cause, int unsigned stall_us, bit stall_high,
                                  bit [7:0] data, output int unsigned mark,
                                  output longint count_from, output longint entry);
    longint expiry;
    next_parity  = PARITY_ODD;
    next_timeout = 16'((cause == OUT_TIMEOUT) ? stall_us : SLOW_TIMEOUT_US);
    wait_armed();
    mark = observed.size();
    case (cause)
      OUT_NONE: begin
        apply_reset(3);
        count_from = cycle_now;
        entry      = cycle_now + 1;
      end
      OUT_STOP:  send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b0));
      OUT_START: send_reference(frame_bits(1'b1, data, parity_for(PARITY_ODD, data), 1'b1));
      default: begin
        send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1), 4, us(1), us(1), us(1
                  ));
        expiry = expiring_tick(frame_start_cycle, stall_us);
        if (stall_high) begin
          run_cycles(int'(expiry - 8 - cycle_now));
        end else begin
          next_clk = 1'b0;
          run_cycles(us(stall_us + 3));
          next_clk = 1'b1;
          run_cycles(1);
        end
      end
    endcase
    if (cause != OUT_NONE) begin
      count_from = last_rise_cycle;
      entry      = (cause == OUT_TIMEOUT) ? expiry + 1 :
        (observed.size() > mark) ? observed[mark].cycle : cycle_now;
    end
  endtask

  // Checks the events observed since mark: exactly the kinds given, in order,
  // each with its data (0 for START and TIMEOUT).
  task automatic expect_events(int unsigned mark, outcome_e kinds[$], bit [7:0] codes[$],
                               string what);
    directed_count++;
    if (!pass(observed.size() == mark + kinds.size())) begin
      $display("%t ERROR: %s: expected %0d events, seen %0d", $realtime, what, kinds.size(),
               observed.size() - mark);
    end else begin
      foreach (kinds[index]) begin
        observed_t       seen;
        outcome_e        seen_kind;
        bit        [7:0] expected_data;
        seen = observed[mark+index];
        seen_kind = outcome_of(seen.error, seen.cause);
        expected_data = (kinds[index] == OUT_START || kinds[index] == OUT_TIMEOUT) ? 8'h00 :
          codes[index];
        if (!pass(seen_kind == kinds[index] && seen.data == expected_data)) begin
          $display("%t ERROR: %s: event %0d %s data %02h, expected %s data %02h", $realtime, what,
                   index, seen_kind.name(), seen.data, kinds[index].name(), expected_data);
        end
      end
    end
  endtask

  // A start edge offset cycles from the first armed cycle a after a way into
  // RX_WAIT_QUIET. A fall before a - 1 finds the count above the re-arm level
  // and reloads it: the whole frame is ignored (its high phases are 40 us). A
  // fall in a - 1 is ignored too, but the receiver arms in a and takes the
  // next fall (d0 = 1) for a start bit read as 1. From a on the fall is a
  // start edge and the frame is received.
  task automatic rearm_point(outcome_e cause, int unsigned stall_us, bit stall_high, int offset);
    outcome_e          expected;
    int unsigned       mark;
    longint            count_from;
    longint            entry;
    longint            armed;
    longint            boundary;
    longint            fall;
    bit          [7:0] data;
    string             what;
    outcome_e          kinds      [$];
    bit          [7:0] codes      [$];
    data = 8'($urandom) | 8'h01;
    expected = (offset < -1) ? OUT_NONE : (offset == -1) ? OUT_START : OUT_GOOD;
    what = {
      $sformatf("start edge %0d cycles from the re-arm after ", offset),
      wait_quiet_cause(cause, stall_high)
    };
    enter_wait_quiet(cause, stall_us, stall_high, data, mark, count_from, entry);
    armed        = armed_cycle(count_from, entry);
    boundary     = boundary_cycle(count_from);
    fall         = armed + offset;
    next_timeout = 16'(SLOW_TIMEOUT_US);
    // A stall held high past REARM_QUIET_US is meant to arm in the cycle after
    // the TIMEOUT strobe.
    if (!pass(
        fall > cycle_now + 3 && (stall_us <= REARM_QUIET_US || !stall_high || armed == entry + 1)
      )) begin
      $display("%t ERROR: %s: set-up, fall at %0d, armed %0d, entry %0d, now %0d", $realtime, what,
               fall, armed, entry, cycle_now);
    end else begin
      if (offset >= 1) begin
        // The re-arm itself, cycle by cycle; the boundary only once the count
        // is at 0 (a stall held high that long has it at the strobe already).
        run_cycles(int'(armed - 1 - cycle_now));
        if (!pass(
            u_dut.state_q === RX_WAIT_QUIET && rx_regs_boundary === (cycle_now >= boundary)
          )) begin
          $display("%t ERROR: %s: cycle %0d before the re-arm, state %s boundary %0d", $realtime,
                   what, cycle_now, u_dut.state_q.name(), rx_regs_boundary);
        end
        run_cycles(1);
        if (!pass(u_dut.state_q === RX_IDLE && rx_regs_boundary === (cycle_now >= boundary))) begin
          $display("%t ERROR: %s: cycle %0d of the re-arm, state %s boundary %0d", $realtime, what,
                   cycle_now, u_dut.state_q.name(), rx_regs_boundary);
        end
      end
      run_cycles(int'(fall - 3 - cycle_now));
      next_data = 1'b0;
      run_cycles(2);
      next_clk = 1'b0;
      run_cycles(1);
    end
    run_cycles(us(40));
    next_clk = 1'b1;
    run_cycles(us(20));
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1) >> 1, 10);
    idle_us(100);
    kinds = {};
    codes = {};
    if (cause != OUT_NONE) begin
      kinds.push_back(cause);
      codes.push_back(data);
    end
    if (expected != OUT_NONE) begin
      kinds.push_back(expected);
      codes.push_back(data);
    end
    expect_events(mark, kinds, codes, what);
  endtask

  // After a way into RX_WAIT_QUIET, the clock high for good: armed from cycle
  // a, the boundary (quiet count 0) still only from the LINE_QUIET_US-th
  // tick on, 69 to 70 us after the rise.
  task automatic boundary_after_rearm(outcome_e cause, int unsigned stall_us, bit stall_high);
    int unsigned       mark;
    longint            count_from;
    longint            entry;
    longint            armed;
    longint            boundary;
    string             what;
    bit          [7:0] data;
    data = 8'($urandom);
    what = $sformatf("boundary after the re-arm after %s", wait_quiet_cause(cause, stall_high));
    enter_wait_quiet(cause, stall_us, stall_high, data, mark, count_from, entry);
    armed    = armed_cycle(count_from, entry);
    boundary = boundary_cycle(count_from);
    directed_count++;
    if (!pass(armed > cycle_now + 1 && boundary > armed)) begin
      $display("%t ERROR: %s: set-up, armed %0d, boundary %0d, now %0d", $realtime, what, armed,
               boundary, cycle_now);
    end else begin
      run_cycles(int'(armed - cycle_now));
      if (!pass(u_dut.state_q === RX_IDLE && rx_regs_boundary === 1'b0)) begin
        $display("%t ERROR: %s: armed cycle %0d, state %s boundary %0d", $realtime, what,
                 cycle_now, u_dut.state_q.name(), rx_regs_boundary);
      end
      run_cycles(int'(boundary - 1 - cycle_now));
      if (!pass(rx_regs_boundary === 1'b0)) begin
        $display("%t ERROR: %s: boundary high in cycle %0d, one before the LINE_QUIET_US-th tick",
                 $realtime, what, cycle_now);
      end
      run_cycles(1);
      if (!pass(rx_regs_boundary === 1'b1 && u_dut.state_q === RX_IDLE)) begin
        $display("%t ERROR: %s: boundary %0d state %s in cycle %0d, expected 1 RX_IDLE", $realtime,
                 what, rx_regs_boundary, u_dut.state_q.name(), cycle_now);
      end
    end
    idle_us(10);
    if (cause == OUT_NONE) expect_outcome(mark, OUT_NONE, data, what);
    else expect_events(mark, {cause}, {data}, what);
  endtask

  // A disable, then a hold, while RX_WAIT_QUIET waits after a STOP error;
  // both take priority over the re-arm. The disable gives RX_OFF in the next
  // cycle, the re-enable RX_WAIT_QUIET again, which arms in the same cycle
  // as without the disable (the quiet count kept running). The hold gives
  // RX_HELD, and its release arms on the high clock through RX_WAIT_HIGH.
  task automatic wait_quiet_priority();
    int unsigned       mark;
    longint            count_from;
    longint            entry;
    longint            armed;
    bit          [7:0] data;
    data = 8'($urandom);
    enter_wait_quiet(OUT_STOP, 0, 1'b0, data, mark, count_from, entry);
    armed = armed_cycle(count_from, entry);
    directed_count++;
    next_enable = 1'b0;
    run_cycles(2);
    if (!pass(u_dut.state_q === RX_OFF)) begin
      $display("%t ERROR: disable in RX_WAIT_QUIET: state %s, expected RX_OFF", $realtime,
               u_dut.state_q.name());
    end
    run_cycles(us(5));
    next_enable = 1'b1;
    run_cycles(2);
    if (!pass(u_dut.state_q === RX_WAIT_QUIET && armed > cycle_now + 1)) begin
      $display("%t ERROR: re-enable in RX_WAIT_QUIET: state %s in cycle %0d, armed %0d", $realtime,
               u_dut.state_q.name(), cycle_now, armed);
    end else begin
      run_cycles(int'(armed - 1 - cycle_now));
      if (!pass(u_dut.state_q === RX_WAIT_QUIET)) begin
        $display("%t ERROR: re-enable in RX_WAIT_QUIET: armed early, cycle %0d", $realtime,
                 cycle_now);
      end
      run_cycles(1);
      if (!pass(u_dut.state_q === RX_IDLE)) begin
        $display("%t ERROR: re-enable in RX_WAIT_QUIET: not armed in cycle %0d", $realtime,
                 cycle_now);
      end
    end
    idle_us(10);
    expect_events(mark, {OUT_STOP}, {data}, "disable in RX_WAIT_QUIET");
    enter_wait_quiet(OUT_STOP, 0, 1'b0, data, mark, count_from, entry);
    next_hold_tx = 1'b1;
    run_cycles(2);
    if (!pass(u_dut.state_q === RX_HELD)) begin
      $display("%t ERROR: hold in RX_WAIT_QUIET: state %s, expected RX_HELD", $realtime,
               u_dut.state_q.name());
    end
    next_hold_tx = 1'b0;
    run_cycles(3);
    if (!pass(u_dut.state_q === RX_IDLE)) begin
      $display("%t ERROR: hold released in RX_WAIT_QUIET: state %s, expected RX_IDLE", $realtime,
               u_dut.state_q.name());
    end
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    idle_us(10);
    expect_events(mark, {OUT_STOP, OUT_GOOD}, {data, data}, "hold in RX_WAIT_QUIET");
  endtask

  // The device of the re-arm case, clocking at 16.7 kHz: clock low 30 us and
  // high 30 us, data changed 15 us after each rise, the start bit driven 5 us
  // before its fall. Sends the first bit_count bits; returns in the cycle of
  // the last rise.
  task automatic send_device(bit [10:0] bits, int unsigned bit_count);
    for (int index = 0; index < bit_count; index++) begin
      if (index != 0) run_cycles(us(15) - 1);
      next_data = bits[index];
      run_cycles((index == 0) ? us(5) : us(15));
      next_clk = 1'b0;
      run_cycles(us(30));
      next_clk = 1'b1;
      run_cycles(1);
    end
  endtask

  // An error from that device (STOP on byte 33; START, one clock pulse with
  // data high; TIMEOUT, byte 33 stalled after d3 with the clock low or high
  // for 900 us at T = 800 us), then 1C and 32, each start edge gap_us after
  // the previous rise: the error and both bytes arrive. A device may start
  // 55 us after a stop rise, so the receiver must be armed by then.
  task automatic device_burst(outcome_e cause, bit stall_high, int unsigned gap_us);
    int unsigned        mark;
    bit          [ 7:0] codes[2] = '{8'h1C, 8'h32};
    bit          [10:0] bits;
    string              what;
    what         = $sformatf("1C 32 %0d us after %s", gap_us, wait_quiet_cause(cause, stall_high));
    next_parity  = PARITY_ODD;
    next_timeout = 16'(800);
    wait_armed();
    mark = observed.size();
    bits = frame_bits(1'b0, 8'h33, parity_for(PARITY_ODD, 8'h33), 1'b1);
    case (cause)
      OUT_STOP:  send_device({1'b0, bits[9:0]}, FRAME_BITS);
      OUT_START: send_device(frame_bits(1'b1, 8'h00, 1'b1, 1'b1), 1);
      default: begin
        send_device(bits, 5);
        if (!stall_high) begin
          run_cycles(us(30) - 1);
          next_clk = 1'b0;
        end
        run_cycles(us(900));
        next_clk = 1'b1;
        run_cycles(1);
      end
    endcase
    foreach (codes[code_index]) begin
      run_cycles(us(gap_us - 5) - 1);
      bits = frame_bits(1'b0, codes[code_index], parity_for(PARITY_ODD, codes[code_index]), 1'b1);
      send_device(bits, FRAME_BITS);
    end
    run_cycles(us(200));
    expect_events(mark, {cause, OUT_GOOD, OUT_GOOD}, {8'h33, codes[0], codes[1]}, what);
  endtask

  // After a good byte or a parity error the receiver stays armed; after a hold
  // it arms on the first high clock.
  task automatic immediate_rearm();
    int unsigned       mark;
    bit          [7:0] data;
    data         = 8'($urandom);
    next_timeout = 16'(SLOW_TIMEOUT_US);
    wait_armed();
    mark = observed.size();
    send_reference(frame_bits(1'b0, data, !parity_for(PARITY_ODD, data), 1'b1));
    send_bits(frame_bits(1'b0, ~data, parity_for(PARITY_ODD, ~data), 1'b1), FRAME_BITS, 2, us(40),
              us(20));
    idle_us(5);
    expect_outcome(mark + 1, OUT_GOOD, ~data, "frame 20 us after a parity error");
    mark = observed.size();
    send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1), FRAME_BITS, 2, us(40), us(
              20));
    idle_us(5);
    expect_outcome(mark, OUT_GOOD, data, "frame 20 us after a good byte");
    // Hold released with the clock high: HELD, WAIT_HIGH, IDLE, then the start
    // edge in the first armed cycle.
    next_hold_regs = 1'b1;
    run_cycles(us(3));
    next_hold_regs = 1'b0;
    next_data      = 1'b0;
    run_cycles(2);
    mark = observed.size();
    send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1), FRAME_BITS, 0, us(40), us(
              20));
    idle_us(5);
    expect_outcome(mark, OUT_GOOD, data, "start edge in the first cycle after WAIT_HIGH");
    // Hold released with the clock low: armed only once it is high.
    next_hold_tx = 1'b1;
    next_clk     = 1'b0;
    run_cycles(us(3));
    next_hold_tx = 1'b0;
    run_cycles(us(10));
    next_clk = 1'b1;
    run_cycles(us(10));
    mark = observed.size();
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    idle_us(5);
    expect_outcome(mark, OUT_GOOD, data, "frame 10 us after the clock rose after a hold");
  endtask

  // A hook (hold, disable, reset) on the fall of edge edge_index, delay cycles
  // later. For a hold the block pulls the clock low, so the device aborts and
  // resends the byte after the release; otherwise the device finishes the frame
  // and sends the next one after the reference gap. The guard rises only for a
  // stop edge taken, that is, a hook on edge 11 that starts after its cycle.
  task automatic hook_at_edge(hook_e kind, int unsigned edge_index, int unsigned delay);
    int unsigned       mark;
    int unsigned       rises_mark;
    bit          [7:0] data;
    bit                emitted;
    data         = 8'($urandom);
    next_timeout = 16'(SLOW_TIMEOUT_US);
    wait_armed();
    mark        = observed.size();
    rises_mark  = guard_rises;
    falls_seen  = 0;
    hook_kind   = kind;
    hook_edge   = edge_index;
    hook_delay  = delay;
    hook_start  = -1;
    hook_cycles = (kind == HOOK_RESET) ? 3 : us(120);
    emitted     = (edge_index == FRAME_BITS) && (delay > 0);
    if (kind == HOOK_HOLD_REGS || kind == HOOK_HOLD_TX) begin
      // Device side: bits until the edge, then the clock seen low while held.
      send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1), edge_index, us(20), us(
                40), 0);
      next_clk = 1'b0;
      while (hook_kind != HOOK_NONE) run_cycles(1);
      run_cycles(3);
      next_clk = 1'b1;
      idle_us(20);
    end else begin
      send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
      while (hook_kind != HOOK_NONE) run_cycles(1);
      idle_us(110 - 20);
    end
    expect_outcome(mark, emitted ? OUT_GOOD : OUT_NONE, data, $sformatf(
                   "%s on edge %0d + %0d cycles", kind.name(), edge_index, delay));
    if (!pass(guard_rises == rises_mark + (emitted ? 1 : 0))) begin
      $display("%t ERROR: %s on edge %0d + %0d cycles: %0d guard rises, expected %0d", $realtime,
               kind.name(), edge_index, delay, guard_rises - rises_mark, emitted ? 1 : 0);
    end
    mark = observed.size();
    idle_us(50);
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    idle_us(5);
    expect_outcome(mark, OUT_GOOD, data, $sformatf(
                   "byte sent again after %s on edge %0d", kind.name(), edge_index));
  endtask

  task automatic hooks_every_edge();
    for (int edge_index = 1; edge_index <= FRAME_BITS; edge_index++) begin
      hook_at_edge(HOOK_HOLD_REGS, edge_index, 0);
      hook_at_edge(HOOK_HOLD_TX, edge_index, 0);
      hook_at_edge((edge_index % 2) ? HOOK_HOLD_REGS : HOOK_HOLD_TX, edge_index, us(25));
      hook_at_edge(HOOK_DISABLE, edge_index, (edge_index % 2) ? 0 : us(50));
      hook_at_edge(HOOK_RESET, edge_index, (edge_index % 2) ? us(30) : 0);
    end
    // Just after the stop edge the byte is already out.
    hook_at_edge(HOOK_HOLD_REGS, FRAME_BITS, 1);
    hook_at_edge(HOOK_HOLD_TX, FRAME_BITS, 1);
  endtask

  // Holds and disables between frames: nothing is emitted, and the next frame
  // is received.
  task automatic between_frames();
    int unsigned       mark;
    bit          [7:0] data;
    data = 8'($urandom);
    wait_armed();
    mark           = observed.size();
    next_hold_regs = 1'b1;
    next_clk       = 1'b0;
    run_cycles(us(200));
    next_hold_regs = 1'b0;
    next_hold_tx   = 1'b1;
    run_cycles(us(20));
    next_hold_tx = 1'b0;
    next_clk     = 1'b1;
    run_cycles(us(50));
    next_enable = 1'b0;
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    send_reference(frame_bits(1'b1, data, parity_for(PARITY_ODD, data), 1'b0));
    idle_us(100);
    expect_outcome(mark, OUT_NONE, data, "holds and disabled frames between frames");
    // The line has been quiet all along: enabling arms within two cycles.
    next_enable = 1'b1;
    run_cycles(2);
    mark = observed.size();
    send_bits(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1), FRAME_BITS, 0, us(40), us(
              40));
    idle_us(5);
    expect_outcome(mark, OUT_GOOD, data, "frame right after enable on a quiet line");
  endtask

  // ------------------------------------------------------- post-stop guard
  // A frame of the given outcome, then the clock after its stop edge (cycle s):
  // low, rising in cycle s + low_cycles (or, for rise_tick > 0, rise_delta
  // cycles after the rise_tick-th tick after s); then, for high_ticks > 0, high
  // for exactly high_ticks ticks (low again fall_offset cycles after the cycle
  // following the last of them, fall_offset below tick_cycles), low for
  // relow_cycles and high for good. The guard must rise in cycle s and be low
  // from the cycle after the first tick that either finds POST_STOP_US ticks of
  // high clock counted or is the GUARD_MAX_US-th after s.
  task automatic guard_timing(outcome_e kind, int unsigned low_cycles, int unsigned rise_tick,
                              int unsigned rise_delta, int unsigned high_ticks,
                              int unsigned fall_offset, int unsigned relow_cycles);
    bit          [ 7:0] data;
    bit          [10:0] bits;
    int unsigned        mark;
    int unsigned        rises_mark;
    longint             stop_cycle;
    longint             rise_cycle;
    longint             fall_cycle;
    longint             rise2_cycle;
    longint             expected_end;
    longint             candidate;
    string              what;
    data = 8'($urandom);
    bits = frame_bits(
      1'b0,
      data,
      (kind == OUT_PARITY) ? !parity_for(
        PARITY_ODD, data
      ) : parity_for(
        PARITY_ODD, data
      ),
      kind != OUT_STOP
    );
    next_timeout = 16'(SLOW_TIMEOUT_US);
    next_parity = PARITY_ODD;
    what = $sformatf(
      "%s, low %0d cycles (tick %0d + %0d), high %0d ticks + %0d, low %0d cycles",
      kind.name(),
      low_cycles,
      rise_tick,
      rise_delta,
      high_ticks,
      fall_offset,
      relow_cycles
    );
    wait_armed();
    if (!pass(rx_regs_guard === 1'b0)) begin
      $display("%t ERROR: guard %s: guard high before the frame", $realtime, what);
    end
    mark       = observed.size();
    rises_mark = guard_rises;
    send_reference(bits, FRAME_BITS - 1);
    next_data = bits[FRAME_BITS-1];
    run_cycles(us(20));
    next_clk = 1'b0;
    run_cycles(1);
    stop_cycle = cycle_now;
    next_data = 1'b1;
    rise_cycle = (rise_tick == 0) ? stop_cycle + low_cycles :
      tick_after(stop_cycle, rise_tick) + rise_delta;
    fall_cycle = -1;
    rise2_cycle = -1;
    if (!pass(rise_cycle > cycle_now && fall_offset < tick_cycles)) begin
      $display("%t ERROR: guard %s: set-up, rise at cycle %0d, now %0d", $realtime, what,
               rise_cycle, cycle_now);
    end else begin
      run_cycles(int'(rise_cycle - 1 - cycle_now));
      next_clk = 1'b1;
      run_cycles(1);
      if (high_ticks != 0) begin
        fall_cycle = tick_at_or_after(rise_cycle) + longint'(high_ticks - 1) * tick_cycles + 1 +
          fall_offset;
        run_cycles(int'(fall_cycle - 1 - cycle_now));
        next_clk = 1'b0;
        run_cycles(1);
        rise2_cycle = fall_cycle + relow_cycles;
        run_cycles(int'(rise2_cycle - 1 - cycle_now));
        next_clk = 1'b1;
        run_cycles(1);
      end
    end
    idle_us(GUARD_MAX_US + LINE_QUIET_US);
    expected_end = tick_after(stop_cycle, GUARD_MAX_US);
    candidate    = quiet_end_tick(rise_cycle, fall_cycle);
    if (candidate >= 0 && candidate < expected_end) expected_end = candidate;
    if (rise2_cycle >= 0) begin
      candidate = quiet_end_tick(rise2_cycle, -1);
      if (candidate < expected_end) expected_end = candidate;
    end
    directed_count++;
    if (!pass(
        observed.size() > mark && outcome_of(
          observed[mark].error,
          observed[mark].cause) == kind && observed[mark].cycle == stop_cycle + 1
      )) begin
      $display("%t ERROR: guard %s: no %s strobe in cycle %0d", $realtime, what, kind.name(),
               stop_cycle + 1);
    end
    if (!pass(
        guard_rises == rises_mark + 1 && guard_last_rise == stop_cycle &&
            guard_last_fall == expected_end + 1
      )) begin
      $display(
        "%t ERROR: guard %s: %0d rises, last rise %0d, fall %0d; expected one rise in the stop edge's cycle %0d and the fall in cycle %0d (tick %0d, GUARD_MAX_US-th tick %0d, rise %0d)",
        $realtime, what, guard_rises - rises_mark, guard_last_rise, guard_last_fall, stop_cycle,
        expected_end + 1, expected_end, tick_after(stop_cycle, GUARD_MAX_US), rise_cycle);
    end
  endtask

  task automatic guard_timing_all();
    outcome_e kinds[3] = '{OUT_GOOD, OUT_PARITY, OUT_STOP};
    // Clock high for 49 to 52 ticks after a 40 us stop-bit low phase, then low
    // past GUARD_MAX_US; for 50 ticks every fall position up to the 51st tick.
    foreach (kinds[kind_index]) begin
      guard_timing(kinds[kind_index], us(40), 0, 0, 49, $urandom_range(0, tick_cycles - 1), us(
                   GUARD_MAX_US));
      for (int offset = 0; offset < int'(tick_cycles); offset++) begin
        guard_timing(kinds[kind_index], us(40) + $urandom_range(0, tick_cycles), 0, 0, 50, offset,
                     us(GUARD_MAX_US));
      end
      guard_timing(kinds[kind_index], us(40), 0, 0, 51, $urandom_range(0, tick_cycles - 1), us(
                   GUARD_MAX_US));
      guard_timing(kinds[kind_index], us(40), 0, 0, 52, $urandom_range(0, tick_cycles - 1), us(
                   GUARD_MAX_US));
      // Clock high for good after the stop edge, from a rise on a tick and off it.
      guard_timing(kinds[kind_index], us(40), 0, 0, 0, 0, 0);
      guard_timing(kinds[kind_index], us(40) + 1, 0, 0, 0, 0, 0);
      // Clock kept low past GUARD_MAX_US after the stop edge.
      guard_timing(kinds[kind_index], us(GUARD_MAX_US + 10), 0, 0, 0, 0, 0);
      // High and low again before POST_STOP_US, then high: the second high
      // phase ends the guard, or the guard counter does.
      guard_timing(kinds[kind_index], us(30), 0, 0, 20, 0, us(10));
      guard_timing(kinds[kind_index], us(30), 0, 0, 30, 0, us(30));
      // Both ends on the same tick and either side of it: a rise on the 69th
      // tick after the stop edge gives the 51st tick of high clock on the
      // 119th; a rise one cycle later or on the 70th tick, on the 120th (both
      // ends at once); a rise one cycle after the 70th tick, on the 121st.
      guard_timing(kinds[kind_index], 0, POST_STOP_US + 19, 0, 0, 0, 0);
      guard_timing(kinds[kind_index], 0, POST_STOP_US + 19, 1, 0, 0, 0);
      guard_timing(kinds[kind_index], 0, POST_STOP_US + 20, 1, 0, 0, 0);
      guard_timing(kinds[kind_index], 0, POST_STOP_US + 20, 0, 0, 0, 0);
    end
  endtask

  // A stop edge while the guard of the previous one is still high, in the very
  // tick that would end that guard: by the high clock (the 51st tick of a 50
  // tick high phase before the stop edge), or by the guard counter (the
  // GUARD_MAX_US-th tick after the first stop edge). The new stop edge sets the
  // guard and reloads the counter: it stays high without a gap and ends
  // GUARD_MAX_US ticks after the second stop edge, the clock being kept low.
  task automatic guard_retrigger(bit by_counter);
    bit          [ 7:0] data;
    bit          [10:0] bits;
    int unsigned        rises_mark;
    int unsigned        mark;
    longint             first_stop;
    longint             second_stop;
    string              what;
    data         = 8'($urandom);
    bits         = frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1);
    what         = by_counter ? "on the GUARD_MAX_US-th tick" : "on the 51st tick of high clock";
    next_timeout = 16'(SLOW_TIMEOUT_US);
    next_parity  = PARITY_ODD;
    wait_armed();
    mark       = observed.size();
    rises_mark = guard_rises;
    // A short first frame: 20 us low phases, a short high after the stop bit.
    send_bits(bits, FRAME_BITS, us(10), us(20), 2);
    first_stop = last_fall_cycle;
    // The second frame follows at once, its edges 2 .. 10 fast enough to end
    // before the chosen tick and, for the counter case, slow enough that its
    // last high phase is shorter than POST_STOP_US.
    next_data  = 1'b0;
    run_cycles(2);
    next_clk = 1'b0;
    run_cycles(2);
    next_clk = 1'b1;
    run_cycles(2);
    send_bits(bits >> 1, FRAME_BITS - 2, 1, by_counter ? us(6) : 2, 2);
    second_stop = by_counter ? tick_after(first_stop, GUARD_MAX_US) :
      tick_at_or_after(last_rise_cycle) + longint'(POST_STOP_US) * tick_cycles;
    next_data = 1'b1;
    if (!pass(
        second_stop > cycle_now + 1 && tick_at_or_after(
          last_rise_cycle) + longint'(POST_STOP_US) * tick_cycles >= second_stop
      )) begin
      $display("%t ERROR: guard stop edge %s: set-up, stop edge at cycle %0d, now %0d", $realtime,
               what, second_stop, cycle_now);
    end else begin
      run_cycles(int'(second_stop - 1 - cycle_now));
      next_clk = 1'b0;
      run_cycles(1);
    end
    directed_count++;
    if (!pass(
        last_fall_cycle == second_stop && tick_at(second_stop) && guard_prev && model.guard_q
      )) begin
      $display("%t ERROR: guard stop edge %s: set-up, fall at %0d, guard %0d", $realtime, what,
               last_fall_cycle, guard_prev);
    end
    run_cycles(us(GUARD_MAX_US + 10));
    idle_us(LINE_QUIET_US + 10);
    if (!pass(
        observed.size() == mark + 2 && observed[mark+1].cycle == second_stop + 1 &&
            !observed[mark+1].error
      )) begin
      $display("%t ERROR: guard stop edge %s: expected two good bytes, the second in cycle %0d",
               $realtime, what, second_stop + 1);
    end
    if (!pass(
        guard_rises == rises_mark + 1 && guard_last_rise == first_stop &&
            guard_last_fall == tick_after(
          second_stop, GUARD_MAX_US) + 1
      )) begin
      $display(
        "%t ERROR: guard stop edge %s: %0d rises, last rise %0d fall %0d; expected one rise in cycle %0d and the fall in cycle %0d",
        $realtime, what, guard_rises - rises_mark, guard_last_rise, guard_last_fall, first_stop,
        tick_after(second_stop, GUARD_MAX_US) + 1);
    end
  endtask

  // A reset inside the guard clears it; without a stop edge it stays low.
  task automatic guard_reset();
    int unsigned       rises_mark;
    bit          [7:0] data;
    data         = 8'($urandom);
    next_timeout = 16'(SLOW_TIMEOUT_US);
    wait_armed();
    rises_mark = guard_rises;
    send_reference(frame_bits(1'b0, data, parity_for(PARITY_ODD, data), 1'b1));
    directed_count++;
    if (!pass(rx_regs_guard === 1'b1 && guard_rises == rises_mark + 1)) begin
      $display("%t ERROR: guard 20 us after a stop bit's rise: %0d, %0d rises", $realtime,
               rx_regs_guard, guard_rises - rises_mark);
    end
    apply_reset(3);
    next_clk = 1'b0;
    run_cycles(us(30));
    next_clk = 1'b1;
    run_cycles(us(20));
    next_clk = 1'b0;
    run_cycles(us(GUARD_MAX_US + 10));
    idle_us(LINE_QUIET_US + 10);
    if (!pass(rx_regs_guard === 1'b0 && guard_rises == rises_mark + 1)) begin
      $display("%t ERROR: guard after a reset inside it: %0d, %0d rises", $realtime, rx_regs_guard,
               guard_rises - rises_mark);
    end
  endtask

  // ---------------------------------------------------------------- random
  // Random frames with random timing and faults; the model is the reference.
  task automatic random_frames_run(int unsigned count);
    for (int frame = 0; frame < count; frame++) begin
      bit          [7:0] data;
      bit                start_bit;
      bit                parity_bit;
      bit                stop_bit;
      int unsigned       bit_count;
      int unsigned       low_us;
      int unsigned       high_us;
      int unsigned       choice;
      data = 8'($urandom);
      start_bit = ($urandom_range(0, 19) == 0);
      parity_bit = ($urandom_range(0, 9) == 0) ? !parity_for(regs_rx_parity, data) :
        parity_for(regs_rx_parity, data);
      stop_bit = ($urandom_range(0, 19) != 0);
      bit_count = ($urandom_range(0, 24) == 0) ? $urandom_range(1, FRAME_BITS - 1) : FRAME_BITS;
      // Settings change between frames, as a commit would leave them.
      if ($urandom_range(0, 29) == 0) next_parity = parity_sense_e'($urandom_range(0, 2));
      if ($urandom_range(0, 29) == 0) begin
        next_timeout = ($urandom_range(0, 1) != 0) ? 16'($urandom_range(2, 40)) :
          16'($urandom_range(800, 1200));
      end else if (next_timeout < 16'(100) && $urandom_range(0, 2) == 0) begin
        next_timeout = 16'(SLOW_TIMEOUT_US);
      end
      choice = $urandom_range(0, 39);
      if (choice == 0) begin
        falls_seen = 0;
        hook_kind  = hook_e'($urandom_range(1, 4));
        hook_edge  = $urandom_range(1, FRAME_BITS);
        hook_delay = $urandom_range(0, us(60));
        // Half of them at the stop edge itself or just after it.
        if ($urandom_range(0, 1) != 0) begin
          hook_edge  = FRAME_BITS;
          hook_delay = $urandom_range(0, 2);
        end
        hook_start = -1;
        hook_cycles = (hook_kind == HOOK_RESET) ? $urandom_range(1, 4) : us($urandom_range(1, 300));
      end
      low_us  = $urandom_range(30, 50);
      high_us = $urandom_range(30, 50);
      for (int index = 0; index < bit_count; index++) begin
        int unsigned setup_cycles;
        int unsigned low_cycles;
        int unsigned high_cycles;
        bit          level;
        level        = (index == 0) ? start_bit : (index == 9) ? parity_bit
                     : (index == 10) ? stop_bit : data[index-1];
        setup_cycles = us(high_us) / 2 + $urandom_range(0, tick_cycles);
        low_cycles = us(low_us) + $urandom_range(0, tick_cycles) - tick_cycles / 2;
        high_cycles = us(high_us) - setup_cycles;
        run_cycles(high_cycles);
        next_data = level;
        run_cycles(setup_cycles);
        next_clk = 1'b0;
        // A filtered glitch that got through: a short high pulse in the low phase.
        if ($urandom_range(0, 199) == 0) begin
          run_cycles($urandom_range(1, low_cycles - 2));
          next_clk = 1'b1;
          run_cycles($urandom_range(1, 3));
          next_clk = 1'b0;
          run_cycles(2);
        end else begin
          run_cycles(low_cycles);
        end
        next_clk = 1'b1;
        if ($urandom_range(0, 299) == 0) next_data = !next_data;
        // The clock kept low after the stop edge, sometimes past GUARD_MAX_US.
        if (index == FRAME_BITS - 1 && $urandom_range(0, 9) == 0) begin
          next_clk = 1'b0;
          run_cycles(us($urandom_range(10, 160)) + $urandom_range(0, tick_cycles));
          next_clk = 1'b1;
        end
      end
      next_data = 1'b1;
      // Inter-frame gap: mostly the reference 110 us, sometimes shorter or
      // longer than the quiet time, sometimes a stall past the timeout.
      case ($urandom_range(
        0, 9
      ))
        0:       run_cycles(us($urandom_range(1, 69)));
        1:       run_cycles(us($urandom_range(60, 80)) + $urandom_range(0, tick_cycles));
        2:       run_cycles(us($urandom_range(200, 1300)));
        3: begin
          // High for about POST_STOP_US, then the clock low (the device, or
          // the block's own hold), then a quiet gap.
          run_cycles(us(POST_STOP_US - 2) + $urandom_range(0, us(4)));
          next_clk       = 1'b0;
          next_hold_regs = ($urandom_range(0, 1) != 0);
          run_cycles(us($urandom_range(5, 150)) + $urandom_range(0, tick_cycles));
          next_clk       = 1'b1;
          next_hold_regs = 1'b0;
          run_cycles(us($urandom_range(90, 130)));
        end
        default: run_cycles(us($urandom_range(90, 130)));
      endcase
      while (hook_kind != HOOK_NONE && hook_start >= 0) run_cycles(1);
      hook_kind      = HOOK_NONE;
      next_hold_regs = 1'b0;
      next_hold_tx   = 1'b0;
      next_enable    = 1'b1;
    end
  endtask

  initial begin
    errors             = 0;
    checks             = 0;
    cycle_now          = 0;
    last_fall_cycle    = -10;
    last_rise_cycle    = 0;
    frame_start_cycle  = -1;
    frame_timeout_us   = 0;
    directed_count     = 0;
    guard_prev         = 1'b0;
    guard_rise_pending = 1'b0;
    guard_rises        = 0;
    guard_last_rise    = -1;
    guard_last_fall    = -1;
    model              = new();
    if (!$value$plusargs("tick_cycles=%d", tick_cycles)) tick_cycles = TICK_CYCLES_DEFAULT;
    if (!$value$plusargs("random_frames=%d", random_frames)) random_frames = RANDOM_FRAMES_DEFAULT;
    $display("tick every %0d cycles, %0d random frames", tick_cycles, random_frames);
    foreach (outcome_count[kind]) outcome_count[kind] = 0;
    hook_kind = HOOK_NONE;
    hook_start = -1;
    falls_seen = 0;
    next_clk = 1'b1;
    next_data = 1'b1;
    next_enable = 1'b0;
    next_parity = PARITY_ODD;
    next_timeout = 16'(SLOW_TIMEOUT_US);
    next_hold_regs = 1'b0;
    next_hold_tx = 1'b0;
    line_status = '{
      us_tick: 1'b0,
      clk_level: 1'b1,
      data_level: 1'b1,
      clk_fall: 1'b0,
      clk_rise: 1'b0
    };
    regs_rx_enable = 1'b0;
    regs_rx_parity = PARITY_ODD;
    regs_rx_timeout_us = 16'(SLOW_TIMEOUT_US);
    regs_rx_inhibit = 1'b0;
    tx_rx_inhibit = 1'b0;
    presetn = 1'b1;
    #1ns;
    presetn = 1'b0;
    run_cycles(5);
    presetn = 1'b1;

    // Disabled: frames produce nothing.
    begin
      int unsigned mark;
      mark = observed.size();
      idle_us(100);
      send_reference(frame_bits(1'b0, 8'h1C, parity_for(PARITY_ODD, 8'h1C), 1'b1));
      send_reference(frame_bits(1'b1, 8'h1C, parity_for(PARITY_ODD, 8'h1C), 1'b0));
      idle_us(100);
      expect_outcome(mark, OUT_NONE, 8'h00, "frames while disabled");
      // Enabled (no hold): OFF, WAIT_QUIET, then armed on the high clock.
      next_enable = 1'b1;
      idle_us(LINE_QUIET_US + 5);
    end

    $display("%t every outcome in each parity sense", $realtime);
    outcomes_all_senses();

    $display("%t timeout limit", $realtime);
    for (int offset = -tick_cycles - 1; offset <= int'(tick_cycles) + 1; offset++) begin
      timeout_limit(offset);
    end

    $display("%t edges on the expiring tick", $realtime);
    for (int edge_index = 2; edge_index <= FRAME_BITS; edge_index++) begin
      timeout_edge_on_expiry(edge_index);
    end

    $display("%t stuck clock", $realtime);
    stuck_clock(1, 1'b0);
    stuck_clock(5, 1'b0);
    stuck_clock(10, 1'b0);
    stuck_clock(6, 1'b1);

    $display("%t re-arming", $realtime);
    // Each way into RX_WAIT_QUIET, the start edge swept cycle by cycle from
    // the tick before the re-arm tick to one cycle after the first armed
    // cycle; a stall held high past REARM_QUIET_US arms at once.
    for (int offset = -int'(tick_cycles) - 2; offset <= 1; offset++) begin
      rearm_point(OUT_NONE, 0, 1'b0, offset);
      rearm_point(OUT_STOP, 0, 1'b0, offset);
      rearm_point(OUT_START, 0, 1'b0, offset);
      rearm_point(OUT_TIMEOUT, FAST_TIMEOUT_US, 1'b0, offset);
      rearm_point(OUT_TIMEOUT, FAST_TIMEOUT_US, 1'b1, offset);
    end
    for (int offset = -1; offset <= 1; offset++) begin
      rearm_point(OUT_TIMEOUT, LONG_STALL_US, 1'b1, offset);
    end
    boundary_after_rearm(OUT_NONE, 0, 1'b0);
    boundary_after_rearm(OUT_STOP, 0, 1'b0);
    boundary_after_rearm(OUT_START, 0, 1'b0);
    boundary_after_rearm(OUT_TIMEOUT, FAST_TIMEOUT_US, 1'b0);
    boundary_after_rearm(OUT_TIMEOUT, FAST_TIMEOUT_US, 1'b1);
    // Back-to-back frames from a legal device right behind each error.
    for (int gap_us = 55; gap_us <= 60; gap_us++) begin
      device_burst(OUT_STOP, 1'b0, gap_us);
      device_burst(OUT_START, 1'b0, gap_us);
      device_burst(OUT_TIMEOUT, 1'b0, gap_us);
    end
    device_burst(OUT_TIMEOUT, 1'b1, 60);
    wait_quiet_priority();
    immediate_rearm();

    $display("%t post-stop guard", $realtime);
    guard_timing_all();
    guard_retrigger(1'b0);
    guard_retrigger(1'b1);
    guard_reset();

    $display("%t hold, disable and reset at every edge", $realtime);
    hooks_every_edge();
    between_frames();

    $display("%t random frames", $realtime);
    next_timeout = 16'(SLOW_TIMEOUT_US);
    random_frames_run(random_frames);
    idle_us(SLOW_TIMEOUT_US + 200);

    $display(
      "%t directed expectations %0d, outcomes: good %0d parity %0d stop %0d start %0d timeout %0d",
      $realtime, directed_count, outcome_count[int'(OUT_GOOD)], outcome_count[int'(OUT_PARITY)],
      outcome_count[int'(OUT_STOP)], outcome_count[int'(OUT_START)],
      outcome_count[int'(OUT_TIMEOUT)]);
    for (int kind = int'(OUT_GOOD); kind <= int'(OUT_TIMEOUT); kind++) begin
      if (!pass(outcome_count[kind] > 0)) begin
        $display("%t ERROR: outcome %s never seen", $realtime, outcome_e'(kind));
      end
    end
    $display(
      "%t guard: %0d rises, %0d stop edges, %0d taken by a hold or disable, %0d ended by the high clock, %0d by GUARD_MAX_US",
      $realtime, guard_rises, model.stop_edges, model.stop_edges_blocked, model.guard_quiet_ends,
      model.guard_max_ends);
    if (!pass(
        guard_rises > 0 && model.stop_edges_blocked > 0 && model.guard_quiet_ends > 0 &&
            model.guard_max_ends > 0
      )) begin
      $display("%t ERROR: a guard case never seen", $realtime);
    end
    $display("%t checks %0d errors %0d", $realtime, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "frame receiver test failed");
    end
    $finish;
  end

endmodule
