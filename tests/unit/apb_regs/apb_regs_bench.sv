// Register-file bench of ps2_host_apb_regs with its commit controller, at
// the parameters it is given: bench stand-ins for the other units (tick, line
// levels, receiver, parser, event FIFO, transmitter status), an APB driver, a
// cycle-accurate register model compared on every output every cycle, a commit
// monitor, directed and random tests. Runs once start is high.
`timescale 1ns / 1ps

import ps2_host_pkg::*;

`include "apb_regs_model.svh"

module apb_regs_bench #(
  parameter int unsigned CLK_MHZ        = 400,
  parameter int unsigned FIFO_DEPTH     = 16,
  parameter int unsigned GLITCH_MAX     = 255,
  parameter int unsigned TIMEOUT_US     = 1000,
  parameter int unsigned INHIBIT_US     = 200,
  parameter int unsigned SYNC_STAGES    = 2,
  parameter int unsigned APB_ADDR_WIDTH = 12,
  parameter string       BENCH_NAME     = "default"
) (
  input  logic        start,
  output logic        done,
  output int unsigned errors,
  output int unsigned checks
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam longint HOLD_CYCLES = longint'(INHIBIT_US) * CLK_MHZ;
  localparam longint WATCHDOG_CYCLES = 6_000_000;
  localparam int unsigned MAX_PRINTS = 40;
  localparam logic [31:0] PARAM0_VALUE = {16'(FIFO_DEPTH), 16'(CLK_MHZ)};
  localparam logic [31:0] PARAM1_VALUE = {16'(INHIBIT_US), 4'b0, 4'(SYNC_STAGES), 8'(GLITCH_MAX)};
  localparam logic [31:0] CONFIG_RESET_WORD = {16'(TIMEOUT_US), 8'(GLITCH_MAX), 8'h00};
  // The driver and the model carry 12-bit byte addresses: the whole space of
  // an address width up to 12 bits.
  localparam int unsigned ADDR_SPACE = 1 << APB_ADDR_WIDTH;
  localparam logic [11:0] ADDR_MASK = 12'(ADDR_SPACE - 1);
  // Boundary pulse timing of the late-boundary test, in cycles after a tick:
  // a gap, a pulse that ends before the next tick, and a late rise that still
  // comes before it.
  localparam int unsigned BOUNDARY_GAP = CLK_MHZ / 40;
  localparam int unsigned BOUNDARY_PULSE = CLK_MHZ / 4;
  localparam int unsigned BOUNDARY_LATE = CLK_MHZ / 20;
  // Longest forced wait worth running after a reset (the default one is 400,000 cycles).
  localparam longint FORCED_AFTER_RESET_CYCLES = 20_000;

  if (APB_ADDR_WIDTH > 12) begin : g_addr_width_check
    $fatal(1, "apb_regs_bench: APB_ADDR_WIDTH %0d above the bench's 12 bits", APB_ADDR_WIDTH);
  end

  // ------------------------------------------------------------------ signals
  logic                               pclk;
  logic                               presetn;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic          [APB_ADDR_WIDTH-1:0] paddr;
  logic          [              31:0] pwdata;
  logic          [               3:0] pstrb;
  logic          [               2:0] pprot;
  logic          [              31:0] prdata;
  logic                               pready;
  logic                               pslverr;
  line_status_t                       frontend_line_status;
  logic                               rx_regs_busy;
  logic                               rx_regs_boundary;
  event_strobe_t                      parser_fifo_event;
  ps2_event_t                         fifo_regs_head;
  logic                               fifo_regs_valid;
  logic                               fifo_regs_full;
  logic          [       LEVEL_W-1:0] fifo_regs_level;
  logic                               fifo_regs_overflow;
  tx_status_t                         tx_regs_status;
  logic                               regs_fifo_pop;
  logic                               regs_fifo_flush;
  ps2_config_t                        regs_active_cfg;
  line_req_t                          regs_frontend_req;
  logic                               regs_rx_inhibit;
  tx_request_t                        regs_tx_request;
  logic                               irq_o;

  ps2_host_apb_regs #(
    .CLK_MHZ       (CLK_MHZ),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .GLITCH_MAX    (GLITCH_MAX),
    .TIMEOUT_US    (TIMEOUT_US),
    .INHIBIT_US    (INHIBIT_US),
    .SYNC_STAGES   (SYNC_STAGES),
    .APB_ADDR_WIDTH(APB_ADDR_WIDTH)
  ) u_dut (
    .pclk                (pclk),
    .presetn             (presetn),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pprot               (pprot),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .frontend_line_status(frontend_line_status),
    .rx_regs_busy        (rx_regs_busy),
    .rx_regs_boundary    (rx_regs_boundary),
    .parser_fifo_event   (parser_fifo_event),
    .fifo_regs_head      (fifo_regs_head),
    .fifo_regs_valid     (fifo_regs_valid),
    .fifo_regs_full      (fifo_regs_full),
    .fifo_regs_level     (fifo_regs_level),
    .fifo_regs_overflow  (fifo_regs_overflow),
    .tx_regs_status      (tx_regs_status),
    .regs_fifo_pop       (regs_fifo_pop),
    .regs_fifo_flush     (regs_fifo_flush),
    .regs_active_cfg     (regs_active_cfg),
    .regs_frontend_req   (regs_frontend_req),
    .regs_rx_inhibit     (regs_rx_inhibit),
    .regs_tx_request     (regs_tx_request),
    .irq_o               (irq_o)
  );

  // The clock runs from start to done, so a finished bench costs nothing.
  initial begin
    pclk = 1'b0;
    wait (start);
    while (done !== 1'b1) #5 pclk = ~pclk;
  end

  // ------------------------------------------------------------- bookkeeping
  // cyc is the number of the cycle whose values the next rising edge samples;
  // a test that drives at a falling edge drives cycle cyc.
  longint      cyc;
  int unsigned error_count;
  int unsigned check_count;

  function automatic void check(input bit ok, input string what, input logic [63:0] expected,
                                input logic [63:0] seen);
    check_count++;
    if (!ok) begin
      error_count++;
      if (error_count <= MAX_PRINTS) begin
        $display("%0t %s cycle %0d: MISMATCH %s: expected 0x%0h, seen 0x%0h", $time, BENCH_NAME,
                 cyc, what, expected, seen);
      end
    end
  endfunction

  // -------------------------------------------------- stand-ins: controls
  // Written by the tests at falling edges, read by the stand-ins at rising
  // edges, so a request made in cycle c shows on the unit outputs in c + 1.
  bit          bg_enable;
  int unsigned bg_push_odds;
  bit          push_req;
  ps2_event_t  push_word;
  bit          boundary_forced;
  bit          boundary_value;
  bit          levels_forced;
  bit          clk_level_value;
  bit          data_level_value;
  bit          rx_busy_value;
  bit          tx_busy_value;
  bit          tx_done_req;
  bit          tx_error_req;

  // Microsecond tick of the front end: one cycle in every CLK_MHZ, random phase.
  int unsigned tick_phase;
  logic        us_tick_q;
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      tick_phase <= $urandom_range(0, CLK_MHZ - 1);
      us_tick_q  <= 1'b0;
    end else begin
      tick_phase <= (tick_phase == CLK_MHZ - 1) ? 0 : tick_phase + 1;
      us_tick_q  <= (tick_phase == CLK_MHZ - 1);
    end
  end

  // Line levels, receiver, parser and transmitter stand-ins (flop outputs).
  logic clk_level_q;
  logic data_level_q;
  logic clk_fall_q;
  logic clk_rise_q;
  assign frontend_line_status = '{
      us_tick: us_tick_q,
      clk_level: clk_level_q,
      data_level: data_level_q,
      clk_fall: clk_fall_q,
      clk_rise: clk_rise_q
    };

  always @(posedge pclk or negedge presetn) begin : stand_ins
    event_strobe_t next_event;
    tx_status_t    next_tx;
    logic          next_clk_level;
    if (!presetn) begin
      parser_fifo_event <= '0;
      rx_regs_busy      <= 1'b0;
      rx_regs_boundary  <= 1'b0;
      tx_regs_status    <= TX_STATUS_IDLE;
      clk_level_q       <= 1'b1;
      data_level_q      <= 1'b1;
      clk_fall_q        <= 1'b0;
      clk_rise_q        <= 1'b0;
    end else begin
      next_event.valid = 1'b0;
      next_event.word  = ps2_event_t'($urandom);
      if (push_req) begin
        next_event.valid = 1'b1;
        next_event.word  = push_word;
        push_req         = 1'b0;
      end else if (bg_enable && $urandom_range(1, bg_push_odds) == 1) begin
        next_event.valid = 1'b1;
      end
      parser_fifo_event <= next_event;

      if (boundary_forced) rx_regs_boundary <= boundary_value;
      else if (bg_enable && $urandom_range(1, 300) == 1) rx_regs_boundary <= !rx_regs_boundary;

      next_tx = '0;
      if (bg_enable) begin
        next_tx.busy  = ($urandom_range(1, 400) == 1) ? !tx_regs_status.busy : tx_regs_status.busy;
        next_tx.done  = ($urandom_range(1, 700) == 1);
        next_tx.error = ($urandom_range(1, 900) == 1);
        next_tx.cause = next_tx.error ? tx_error_e'($urandom_range(1, 2)) : TX_ERR_NONE;
        if ($urandom_range(1, 200) == 1) rx_regs_busy <= !rx_regs_busy;
      end else begin
        next_tx.busy = tx_busy_value;
        rx_regs_busy <= rx_busy_value;
      end
      if (tx_done_req) next_tx.done = 1'b1;
      if (tx_error_req) begin
        next_tx.error = 1'b1;
        next_tx.cause = TX_ERR_NACK;
      end
      tx_done_req  = 1'b0;
      tx_error_req = 1'b0;
      tx_regs_status <= next_tx;

      if (levels_forced) begin
        next_clk_level = clk_level_value;
        data_level_q <= data_level_value;
      end else begin
        next_clk_level = ($urandom_range(1, 150) == 1) ? !clk_level_q : clk_level_q;
        if ($urandom_range(1, 150) == 1) data_level_q <= !data_level_q;
      end
      clk_level_q <= next_clk_level;
      clk_fall_q  <= clk_level_q && !next_clk_level;
      clk_rise_q  <= !clk_level_q && next_clk_level;
    end
  end

  // Behavioural event FIFO: pops and flushes come from the DUT. Flush wins,
  // a pop at full makes room for a push, a push at full is dropped.
  ps2_event_t fifo_queue[$];
  always @(posedge pclk or negedge presetn) begin : fifo_stand_in
    bit dropped;
    if (!presetn) begin
      fifo_queue.delete();
      fifo_regs_valid    <= 1'b0;
      fifo_regs_full     <= 1'b0;
      fifo_regs_level    <= '0;
      fifo_regs_overflow <= 1'b0;
      fifo_regs_head     <= ps2_event_t'($urandom);
    end else begin
      dropped = 1'b0;
      if (regs_fifo_flush) begin
        fifo_queue.delete();
      end else begin
        if (regs_fifo_pop && fifo_queue.size() != 0) void'(fifo_queue.pop_front());
        if (parser_fifo_event.valid) begin
          if (fifo_queue.size() < FIFO_DEPTH) fifo_queue.push_back(parser_fifo_event.word);
          else dropped = 1'b1;
        end
      end
      fifo_regs_overflow <= dropped;
      fifo_regs_valid    <= (fifo_queue.size() != 0);
      fifo_regs_full     <= (fifo_queue.size() == FIFO_DEPTH);
      fifo_regs_level    <= LEVEL_W'(fifo_queue.size());
      // An empty FIFO shows garbage at the head: DATA must not pass it on.
      fifo_regs_head     <= (fifo_queue.size() != 0) ? fifo_queue[0] : ps2_event_t'($urandom);
    end
  end

  // ------------------------------------------------------ model and monitors
  apb_regs_model model = new(CLK_MHZ, FIFO_DEPTH, GLITCH_MAX, TIMEOUT_US, INHIBIT_US, SYNC_STAGES);

  typedef struct {
    longint      write_cycle;
    int unsigned timeout;
    int unsigned start_tick;
    bit          start_boundary;
    longint      hold_rise;
    longint      hold_cycles;
    longint      release_cycle;
    int unsigned joins;
  } commit_record_t;

  commit_record_t commit_log                              [$];
  commit_record_t seq;
  bit             seq_open;
  bit             seq_waiting;
  longint         swap_cycle;
  ps2_config_t    swap_shadow;
  int unsigned    hold_rise_count;
  longint         last_hold_rise;
  int unsigned    release_count;
  longint         last_tick_cycle;
  logic           req_prev;
  logic           tick_prev;
  ps2_config_t    active_prev;
  longint         worst_bound;
  longint         worst_limit;
  longint         worst_target;
  int             tx_latency;
  int unsigned    tx_seen_count;
  bit             trace_irq = $test$plusargs("trace_irq");

  function automatic regs_in_t gather_inputs();
    regs_in_t in_now;
    in_now.psel          = psel;
    in_now.penable       = penable;
    in_now.pwrite        = pwrite;
    in_now.paddr         = paddr;
    in_now.pwdata        = pwdata;
    in_now.pstrb         = pstrb;
    in_now.line          = frontend_line_status;
    in_now.rx_busy       = rx_regs_busy;
    in_now.rx_boundary   = rx_regs_boundary;
    in_now.parser_event  = parser_fifo_event;
    in_now.fifo_head     = fifo_regs_head;
    in_now.fifo_valid    = fifo_regs_valid;
    in_now.fifo_full     = fifo_regs_full;
    in_now.fifo_level    = 9'(fifo_regs_level);
    in_now.fifo_overflow = fifo_regs_overflow;
    in_now.tx_status     = tx_regs_status;
    return in_now;
  endfunction

  function automatic void compare_outputs(regs_out_t expected);
    if (!expected.prdata_dont_care) begin
      check(prdata == expected.prdata, $sformatf("prdata of a read of 0x%03h", paddr & 12'hFFC),
            expected.prdata, prdata);
    end
    check(pready == expected.pready, "pready", expected.pready, pready);
    check(pslverr == expected.pslverr, "pslverr", expected.pslverr, pslverr);
    check(regs_fifo_pop == expected.fifo_pop, "regs_fifo_pop", expected.fifo_pop, regs_fifo_pop);
    check(regs_fifo_flush == expected.fifo_flush, "regs_fifo_flush", expected.fifo_flush,
          regs_fifo_flush);
    check(regs_active_cfg == expected.active_cfg, "regs_active_cfg", expected.active_cfg,
          regs_active_cfg);
    check(regs_frontend_req == expected.frontend_req, "regs_frontend_req", expected.frontend_req,
          regs_frontend_req);
    check(regs_rx_inhibit == expected.rx_inhibit, "regs_rx_inhibit", expected.rx_inhibit,
          regs_rx_inhibit);
    check(irq_o == expected.irq, "irq_o", expected.irq, irq_o);
  endfunction

  // The spec leaves the cycle of the transmit request open (access phase or
  // the cycle after); it must be one of them, the same for every write, one
  // cycle long and carry the written byte.
  function automatic void check_tx_request();
    if (regs_tx_request.valid) begin
      if (model.tx_cycle_queue.size() == 0 || model.tx_cycle_queue[0] > cyc ||
          cyc - model.tx_cycle_queue[0] > 1) begin
        check(1'b0, "regs_tx_request.valid without a TX_DATA write", 0, 1);
      end else begin
        if (tx_latency < 0) tx_latency = int'(cyc - model.tx_cycle_queue[0]);
        check(cyc - model.tx_cycle_queue[0] == tx_latency, "regs_tx_request latency", tx_latency,
              cyc - model.tx_cycle_queue[0]);
        check(regs_tx_request.data == model.tx_data_queue[0], "regs_tx_request.data",
              model.tx_data_queue[0], regs_tx_request.data);
        void'(model.tx_cycle_queue.pop_front());
        void'(model.tx_data_queue.pop_front());
        tx_seen_count++;
      end
    end
    while (model.tx_cycle_queue.size() != 0 && cyc >= model.tx_cycle_queue[0] + 1) begin
      check(1'b0, "regs_tx_request missing after a TX_DATA write", 1, 0);
      void'(model.tx_cycle_queue.pop_front());
      void'(model.tx_data_queue.pop_front());
    end
  endfunction

  // Commit monitor: hold alignment and length, receiver hold, ACTIVE only
  // changing after a swap and equal to the swap cycle's shadow, and the bound
  // from the COMMIT write to the pin release (one cycle after the request
  // drops, the front end's OE flop) with ACTIVE new.
  function automatic void monitor_commit(regs_in_t in_now, ps2_config_t shadow_now);
    bit     commit_write;
    bit     req_now;
    longint bound;
    longint limit;
    longint target;
    commit_write = in_now.psel && in_now.penable && in_now.pwrite &&
      (apb_regs_model::word_offset(in_now.paddr) == REG_CMD) && in_now.pstrb[0] && in_now.pwdata[0];
    req_now = regs_frontend_req.clk_low;
    if (cyc == swap_cycle + 1) begin
      check(!req_now && !regs_rx_inhibit, "hold and receiver hold low in RELEASE", 0, {
            req_now, regs_rx_inhibit});
      check(regs_active_cfg == swap_shadow, "ACTIVE at release equals the shadow of the swap cycle",
            swap_shadow, regs_active_cfg);
      seq.release_cycle = cyc;
      bound             = cyc - seq.write_cycle;
      limit             = (longint'(seq.timeout) - 1 + INHIBIT_US) * CLK_MHZ + 2;
      target            = (longint'(seq.timeout) + INHIBIT_US) * CLK_MHZ;
      check(bound <= limit, "commit bound (write to pin release)", limit, bound);
      if (worst_bound < 0 || bound * worst_target > worst_bound * target) begin
        worst_bound  = bound;
        worst_limit  = limit;
        worst_target = target;
      end
      $display("%0t: commit written in cycle %0d, TIMEOUT_US %0d, %0d joined,", $time,
               seq.write_cycle, seq.timeout, seq.joins);
      $display("    hold after tick %0d (%s), released after %0d cycles (bound %0d, target %0d)",
               seq.start_tick, seq.start_boundary ? "boundary" : "forced", bound, limit, target);
      commit_log.push_back(seq);
      seq_open = 1'b0;
      release_count++;
    end else begin
      check(regs_active_cfg == active_prev, "ACTIVE unchanged outside the cycle after a swap",
            active_prev, regs_active_cfg);
    end
    if (commit_write) begin
      if (!seq_open) begin
        seq             = '{default: 0};
        seq.write_cycle = cyc;
        seq.timeout     = regs_active_cfg.timeout_us;
        seq_open        = 1'b1;
        seq_waiting     = 1'b1;
      end else begin
        seq.joins++;
      end
    end
    if (seq_waiting && cyc > seq.write_cycle && in_now.line.us_tick) begin
      seq.start_tick++;
      seq.start_boundary = in_now.rx_boundary;
    end
    if (req_now && !req_prev) begin
      check(tick_prev, "hold request rises the cycle after a tick", 1, tick_prev);
      check(seq_open && seq_waiting, "hold request only for a pending COMMIT", 1,
            seq_open && seq_waiting);
      seq_waiting    = 1'b0;
      seq.hold_rise  = cyc;
      last_hold_rise = cyc;
      hold_rise_count++;
    end
    if (!req_now && req_prev) begin
      seq.hold_cycles = cyc - seq.hold_rise;
      check(seq.hold_cycles == HOLD_CYCLES, "hold request length in cycles", HOLD_CYCLES,
            seq.hold_cycles);
      check(tick_prev, "hold request ends on a tick", 1, tick_prev);
      check(regs_rx_inhibit, "receiver hold high in SWAP", 1, regs_rx_inhibit);
      swap_cycle  = cyc;
      swap_shadow = shadow_now;
    end
    if (req_now) check(regs_rx_inhibit, "receiver hold high in INHIBIT", 1, regs_rx_inhibit);
  endfunction

  always @(posedge pclk) begin : model_check
    regs_in_t    in_now;
    ps2_config_t shadow_now;
    in_now = gather_inputs();
    if (!presetn) begin
      model.reset();
      compare_outputs(model.outputs(in_now));
      seq_open    = 1'b0;
      seq_waiting = 1'b0;
      swap_cycle  = -10;
      req_prev    = 1'b0;
      tick_prev   = 1'b0;
      active_prev = model.reset_config();
    end else begin
      if (trace_irq) begin
        if (in_now.psel && in_now.penable && apb_regs_model::word_offset(
            in_now.paddr
          ) == REG_IRQ_STATUS) begin
          $display("%0t cycle %0d: IRQ_STATUS %s data 0x%08h strb %b prdata 0x%0h", $time, cyc,
                   in_now.pwrite ? "write" : "read", in_now.pwdata, in_now.pstrb, prdata);
        end
        if (in_now.tx_status.done || in_now.tx_status.error || in_now.fifo_overflow ||
            (in_now.parser_event.valid && in_now.parser_event.word.error)) begin
          $display("%0t cycle %0d: sticky event tx_done %b tx_error %b overflow %b error %b",
                   $time, cyc, in_now.tx_status.done, in_now.tx_status.error, in_now.fifo_overflow,
                   in_now.parser_event.valid && in_now.parser_event.word.error);
        end
      end
      shadow_now = model.shadow;
      compare_outputs(model.outputs(in_now));
      model.step(in_now, cyc);
      check_tx_request();
      monitor_commit(in_now, shadow_now);
      req_prev    = regs_frontend_req.clk_low;
      tick_prev   = in_now.line.us_tick;
      active_prev = regs_active_cfg;
      if (in_now.line.us_tick) last_tick_cycle = cyc;
    end
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("%0t %s: watchdog: %0d cycles", $time, BENCH_NAME, cyc);
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // ------------------------------------------------------------- APB driver
  // Every task is entered at a falling edge and returns at a falling edge;
  // consecutive calls give back-to-back transfers.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(negedge pclk);
    penable = 1'b1;
    #1;
    check(pready, "pready in the access phase", 1, pready);
    rdata = prdata;
    err   = pslverr;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    addr = addr & ADDR_MASK;
    apb_transfer(1'b1, addr | 12'($urandom_range(0, 3)), wdata, strb, rdata, err);
    check(err == !apb_regs_model::is_mapped(addr & 12'hFFC), $sformatf(
          "pslverr of a write to 0x%03h", addr), !apb_regs_model::is_mapped(addr & 12'hFFC), err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    addr = addr & ADDR_MASK;
    apb_transfer(1'b0, addr | 12'($urandom_range(0, 3)), '0, '0, rdata, err);
    check(err == !apb_regs_model::is_mapped(addr & 12'hFFC), $sformatf(
          "pslverr of a read of 0x%03h", addr), !apb_regs_model::is_mapped(addr & 12'hFFC), err);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string what, input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check((rdata & mask) == (expected & mask), what, expected & mask, rdata & mask);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge pclk);
  endtask

  task automatic wait_until_cycle(input longint target);
    check(cyc <= target, "test timing: target cycle already passed", target, cyc);
    while (cyc < target) @(negedge pclk);
  endtask

  // Returns at the falling edge of the cycle before a tick cycle.
  task automatic wait_before_tick();
    @(negedge pclk);
    while (cyc != last_tick_cycle + CLK_MHZ - 1) @(negedge pclk);
  endtask

  // Returns at the falling edge just after a tick cycle was sampled.
  task automatic wait_ticks(input int unsigned count);
    repeat (count) begin
      while (!us_tick_q) @(negedge pclk);
      @(negedge pclk);
    end
  endtask

  task automatic push_event(input ps2_event_t word);
    push_req  = 1'b1;
    push_word = word;
    @(negedge pclk);
  endtask

  task automatic wait_release(input int unsigned count, input string what);
    longint start;
    start = cyc;
    while (release_count < count && cyc - start < 2_000_000) @(negedge pclk);
    check(release_count >= count, {"commit released: ", what}, count, release_count);
    idle(2);
  endtask

  task automatic wait_hold_rise(input int unsigned count);
    longint start;
    start = cyc;
    while (hold_rise_count < count && cyc - start < 1_000_000) @(negedge pclk);
    check(hold_rise_count >= count, "hold request rose", count, hold_rise_count);
  endtask

  task automatic quiet_bench();
    bg_enable        = 1'b0;
    levels_forced    = 1'b1;
    clk_level_value  = 1'b1;
    data_level_value = 1'b1;
    rx_busy_value    = 1'b0;
    tx_busy_value    = 1'b0;
    boundary_forced  = 1'b1;
    boundary_value   = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    psel    = 1'b0;
    penable = 1'b0;
    presetn = 1'b0;
    idle(cycles);
    presetn = 1'b1;
    idle(1);
  endtask

  task automatic flush_fifo();
    apb_write(REG_CMD, 32'h2, 4'h1);
    idle(1);
  endtask

  task automatic fill_fifo(input int unsigned count);
    repeat (count) push_event(ps2_event_t'($urandom));
    idle(2);
  endtask

  function automatic logic [31:0] random_config_word(input int unsigned timeout);
    logic [31:0] word;
    word        = $urandom;
    word[31:16] = 16'(timeout);
    return word;
  endfunction

  // ---------------------------------------------------------------- tests
  task automatic test_reset_values();
    logic [31:0] expected;
    $display("%0t: test reset values", $time);
    read_expect(REG_ID, ID_VALUE, "ID");
    read_expect(REG_PARAM0, PARAM0_VALUE, "PARAM0");
    read_expect(REG_PARAM1, PARAM1_VALUE, "PARAM1");
    read_expect(REG_CONFIG, CONFIG_RESET_WORD, "CONFIG reset");
    read_expect(REG_ACTIVE, CONFIG_RESET_WORD, "ACTIVE reset");
    read_expect(REG_CMD, 32'h0, "CMD reads 0");
    // Quiet bench: FIFO empty, both lines high.
    read_expect(REG_STATUS, 32'h0000_00C1, "STATUS reset");
    read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    read_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    read_expect(REG_IRQ_LEVEL, 32'h1, "IRQ_LEVEL reset");
    read_expect(REG_DATA, 32'h0, "DATA reset");
    read_expect(REG_TX_DATA, 32'h0, "TX_DATA reads 0");
    check(regs_active_cfg == model.reset_config(), "regs_active_cfg reset", model.reset_config(),
          regs_active_cfg);
    check(!irq_o && !regs_frontend_req.clk_low && !regs_rx_inhibit, "outputs idle after reset", 0, {
          irq_o, regs_frontend_req.clk_low, regs_rx_inhibit});
  endtask

  // Every offset of the address space: the unmapped ones answer PSLVERR, read
  // 0 and change nothing; then the writable registers read back unchanged.
  task automatic test_unmapped();
    logic [31:0] rdata;
    logic        err;
    logic [31:0] config_before;
    logic [31:0] enable_before;
    logic [31:0] level_before;
    $display("%0t: test unmapped offsets", $time);
    apb_write(REG_IRQ_STATUS, 32'h1F, 4'h1);
    apb_write(REG_CONFIG, random_config_word($urandom_range(2, 65535)));
    apb_write(REG_IRQ_ENABLE, 32'h0000_0015, 4'h1);
    apb_write(REG_IRQ_LEVEL, 32'h0000_0007, 4'h3);
    apb_read(REG_CONFIG, config_before);
    apb_read(REG_IRQ_ENABLE, enable_before);
    apb_read(REG_IRQ_LEVEL, level_before);
    for (int unsigned offset = 0; offset < ADDR_SPACE; offset += 4) begin
      if (!apb_regs_model::is_mapped(12'(offset))) begin
        apb_transfer(1'b1, 12'(offset) | 12'($urandom_range(0, 3)), 32'hFFFF_FFFF, 4'($urandom),
                     rdata, err);
        check(err, $sformatf("pslverr on a write to unmapped 0x%03h", offset), 1, err);
        apb_transfer(1'b0, 12'(offset) | 12'($urandom_range(0, 3)), '0, '0, rdata, err);
        check(err, $sformatf("pslverr on a read of unmapped 0x%03h", offset), 1, err);
        check(rdata == 0, $sformatf("read data of unmapped 0x%03h", offset), 0, rdata);
        if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
      end
    end
    read_expect(REG_CONFIG, config_before, "CONFIG unchanged by unmapped writes");
    read_expect(REG_IRQ_ENABLE, enable_before, "IRQ_ENABLE unchanged by unmapped writes");
    read_expect(REG_IRQ_LEVEL, level_before, "IRQ_LEVEL unchanged by unmapped writes");
    read_expect(REG_ACTIVE, CONFIG_RESET_WORD, "ACTIVE unchanged by unmapped writes");
    read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS unchanged by unmapped writes", 32'h1F);
  endtask

  // Read-only registers: a write is accepted without error and changes nothing.
  task automatic test_read_only_writes();
    logic [11:0] ro_offsets[6] = '{
      REG_ID,
      REG_PARAM0,
      REG_PARAM1,
      REG_ACTIVE,
      REG_STATUS,
      REG_DATA
    };
    $display("%0t: test writes to read-only registers", $time);
    fill_fifo(3);
    foreach (ro_offsets[index]) apb_write(ro_offsets[index], $urandom, 4'($urandom));
    apb_write(REG_ACTIVE, 32'hFFFF_FFFF, 4'hF);
    read_expect(REG_ID, ID_VALUE, "ID after write");
    read_expect(REG_PARAM0, PARAM0_VALUE, "PARAM0 after write");
    read_expect(REG_PARAM1, PARAM1_VALUE, "PARAM1 after write");
    read_expect(REG_ACTIVE, CONFIG_RESET_WORD, "ACTIVE after write");
    check(fifo_regs_level == 3, "a DATA write pops nothing", 3, fifo_regs_level);
    flush_fifo();
  endtask

  task automatic test_clamps();
    $display("%0t: test clamps after byte-lane merging", $time);
    apb_write(REG_CONFIG, 32'hFFFF_FFFF, 4'hF);
    read_expect(REG_CONFIG, 32'hFFFF_FF19, "CONFIG all ones: parity 3 stores 0, reserved 0");
    apb_write(REG_CONFIG, 32'h0000_0000, 4'hC);
    read_expect(REG_CONFIG, 32'h0002_FF19, "CONFIG TIMEOUT_US 0 stores 2");
    apb_write(REG_CONFIG, 32'h0100_0000, 4'h8);
    read_expect(REG_CONFIG, 32'h0102_FF19, "CONFIG TIMEOUT_US upper lane only");
    apb_write(REG_CONFIG, 32'h0001_0000, 4'hC);
    read_expect(REG_CONFIG, 32'h0002_FF19, "CONFIG TIMEOUT_US 1 stores 2");
    apb_write(REG_CONFIG, 32'h0003_0000, 4'h4);
    read_expect(REG_CONFIG, 32'h0003_FF19, "CONFIG TIMEOUT_US lower lane only");
    apb_write(REG_CONFIG, 32'h0000_0000, 4'h4);
    read_expect(REG_CONFIG, 32'h0002_FF19, "CONFIG TIMEOUT_US 0 after merge stores 2");
    apb_write(REG_CONFIG, 32'h1234_0000, 4'h2);
    read_expect(REG_CONFIG, 32'h0002_0019, "CONFIG GLITCH_LEN lane alone");
    apb_write(REG_CONFIG, 32'h0000_00E6, 4'h1);
    read_expect(REG_CONFIG, 32'h0002_0000, "CONFIG parity 3 stores 0, reserved bits ignored");
    apb_write(REG_CONFIG, 32'hFFFF_FF04, 4'h1);
    read_expect(REG_CONFIG, 32'h0002_0004, "CONFIG parity ignore");
    apb_write(REG_CONFIG, 32'hFFFF_FF0B, 4'h0);
    read_expect(REG_CONFIG, 32'h0002_0004, "CONFIG write without strobes");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0000, 4'h3);
    read_expect(REG_IRQ_LEVEL, 32'h1, "IRQ_LEVEL 0 stores 1");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0011, 4'h3);
    read_expect(REG_IRQ_LEVEL, 32'h10, "IRQ_LEVEL 17 stores FIFO_DEPTH");
    apb_write(REG_IRQ_LEVEL, 32'hFFFF_FFFF, 4'hF);
    read_expect(REG_IRQ_LEVEL, 32'h10, "IRQ_LEVEL 0x1FF stores FIFO_DEPTH");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0005, 4'h1);
    read_expect(REG_IRQ_LEVEL, 32'h5, "IRQ_LEVEL 5");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0100, 4'h2);
    read_expect(REG_IRQ_LEVEL, 32'h10, "IRQ_LEVEL bit 8 lane merged with 5 stores FIFO_DEPTH");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0100, 4'h1);
    read_expect(REG_IRQ_LEVEL, 32'h1, "IRQ_LEVEL low lane 0 stores 1");
    apb_write(REG_IRQ_LEVEL, 32'hFFFF_FE03, 4'h3);
    read_expect(REG_IRQ_LEVEL, 32'h3, "IRQ_LEVEL reserved bits ignored");
    apb_write(REG_IRQ_LEVEL, 32'h0000_0009, 4'h0);
    read_expect(REG_IRQ_LEVEL, 32'h3, "IRQ_LEVEL write without strobes");
    apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h1);
    read_expect(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE all ones");
    apb_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'hE);
    read_expect(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE without pstrb[0]");
    apb_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'h1);
    read_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE cleared");
    apb_write(REG_IRQ_LEVEL, 32'h1, 4'h1);
  endtask

  // Random transfers to every register (mapped and not) with random data,
  // strobes and gaps, while the stand-ins push events and move the inputs.
  task automatic test_random_registers(input int unsigned count, input bit allow_commit);
    logic [11:0] offsets[14] = '{
      REG_ID,
      REG_PARAM0,
      REG_PARAM1,
      REG_CONFIG,
      REG_ACTIVE,
      REG_CMD,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_IRQ_LEVEL,
      REG_DATA,
      REG_TX_DATA,
      12'h00C,
      12'h034
    };
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    if (count > 50) $display("%0t: test random registers (%0d transfers)", $time, count);
    for (int unsigned index = 0; index < count; index++) begin
      addr = offsets[$urandom_range(0, 13)];
      if ($urandom_range(0, 9) == 0) addr = 12'($urandom) & 12'hFFC & ADDR_MASK;
      wdata = $urandom;
      case (addr)
        REG_CMD:       if (!allow_commit || $urandom_range(0, 19) != 0) wdata[0] = 1'b0;
        REG_IRQ_LEVEL: if ($urandom_range(0, 1) == 0) wdata[8:0] = 9'($urandom_range(0, 20));
        REG_CONFIG: begin
          if ($urandom_range(0, 3) == 0) wdata[31:16] = 16'($urandom_range(0, 3));
          if ($urandom_range(0, 3) == 0) wdata[31:16] = 16'($urandom_range(2, 12));
        end
        default:       ;
      endcase
      if ($urandom_range(0, 1) == 0) apb_write(addr, wdata, 4'($urandom));
      else apb_read(addr, rdata);
      if ($urandom_range(0, 2) == 0) idle($urandom_range(1, 4));
    end
  endtask

  // Each sticky source: set in the cycle after its event, kept by a write
  // without pstrb[0], cleared by W1C, kept when the event and the clear share
  // the access cycle.
  task automatic raise_source(input int unsigned bit_index);
    ps2_event_t word;
    case (bit_index)
      IRQ_OVERFLOW: begin
        push_req  = 1'b1;
        push_word = ps2_event_t'($urandom);
      end
      IRQ_ERROR: begin
        word       = ps2_event_t'($urandom);
        word.error = 1'b1;
        push_req   = 1'b1;
        push_word  = word;
      end
      IRQ_TX_DONE:  tx_done_req = 1'b1;
      IRQ_TX_ERROR: tx_error_req = 1'b1;
      default:      ;
    endcase
  endtask

  task automatic test_w1c();
    int unsigned        sources   [4] = '{IRQ_OVERFLOW, IRQ_ERROR, IRQ_TX_DONE, IRQ_TX_ERROR};
    logic        [31:0] mask;
    ps2_event_t         good_word;
    $display("%0t: test W1C of each sticky source", $time);
    foreach (sources[index]) begin
      mask = 32'h1 << sources[index];
      if (sources[index] == IRQ_OVERFLOW) fill_fifo(FIFO_DEPTH);
      else flush_fifo();
      apb_write(REG_IRQ_STATUS, 32'h1F, 4'h1);
      read_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS sticky bits clear", 32'h1F);
      apb_write(REG_IRQ_ENABLE, mask, 4'h1);
      // Requested at this falling edge: the event is in the next cycle (the
      // overflow strobe one cycle later), the bit set the cycle after it.
      raise_source(sources[index]);
      idle((sources[index] == IRQ_OVERFLOW) ? 3 : 2);
      read_expect(REG_IRQ_STATUS, mask, $sformatf("IRQ_STATUS bit %0d set", sources[index]), mask);
      check(irq_o, "irq_o with the source enabled", 1, irq_o);
      apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE);
      read_expect(REG_IRQ_STATUS, mask, "W1C without pstrb[0] keeps the bit", mask);
      apb_write(REG_IRQ_STATUS, ~mask, 4'h1);
      read_expect(REG_IRQ_STATUS, mask, "W1C of other bits keeps the bit", mask);
      // Set and clear in the same cycle: the bit stays set.
      if (sources[index] == IRQ_OVERFLOW) begin
        raise_source(sources[index]);
        @(negedge pclk);
      end else begin
        raise_source(sources[index]);
      end
      apb_write(REG_IRQ_STATUS, mask, 4'h1);
      read_expect(REG_IRQ_STATUS, mask, "set and clear in the same cycle: bit set", mask);
      apb_write(REG_IRQ_STATUS, mask, 4'h1);
      read_expect(REG_IRQ_STATUS, 32'h0, "W1C clears the bit", mask);
      idle(2);
      check(!irq_o, "irq_o low after the clear", 0, irq_o);
    end
    // A good event does not set ERROR.
    flush_fifo();
    good_word       = ps2_event_t'($urandom);
    good_word.error = 1'b0;
    push_event(good_word);
    idle(1);
    read_expect(REG_IRQ_STATUS, 32'h0, "a good event does not set ERROR", 32'h2);
    flush_fifo();
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'h1);
  endtask

  // FIFO_LEVEL source against thresholds while the FIFO fills and drains;
  // DATA returns the events in order.
  task automatic test_fifo_level_irq();
    logic        [31:0] thresholds[5] = '{32'h1, 32'h10, 32'h0, 32'h1FF, 32'h0};
    int unsigned        threshold;
    ps2_event_t         pushed    [$];
    ps2_event_t         word;
    logic        [31:0] rdata;
    $display("%0t: test FIFO_LEVEL interrupt and DATA order", $time);
    thresholds[4] = $urandom_range(2, 15);
    apb_write(REG_IRQ_ENABLE, 32'h20, 4'h1);
    foreach (thresholds[index]) begin
      flush_fifo();
      apb_write(REG_IRQ_LEVEL, thresholds[index], 4'h3);
      threshold = (thresholds[index][8:0] == 0) ? 1 :
          (thresholds[index][8:0] > FIFO_DEPTH) ? FIFO_DEPTH : thresholds[index][8:0];
      read_expect(REG_IRQ_LEVEL, threshold, "IRQ_LEVEL threshold");
      pushed.delete();
      for (int unsigned level = 1; level <= FIFO_DEPTH; level++) begin
        word = ps2_event_t'($urandom);
        pushed.push_back(word);
        push_event(word);
        idle(1);
        read_expect(REG_IRQ_STATUS, (level >= threshold) ? 32'h20 : 32'h0, $sformatf(
                    "FIFO_LEVEL at level %0d threshold %0d", level, threshold), 32'h20);
        read_expect(REG_STATUS, {7'b0, 9'(level), 16'h0}, "STATUS.LEVEL", 32'h01FF_0000);
        check(irq_o == (level >= threshold), "irq_o from FIFO_LEVEL", level >= threshold, irq_o);
      end
      for (int unsigned level = FIFO_DEPTH; level >= 1; level--) begin
        apb_read(REG_DATA, rdata);
        word = pushed.pop_front();
        check(rdata == {1'b1, 18'b0, word}, "DATA returns the oldest event", {1'b1, 18'b0, word},
              rdata);
        idle(1);
        check(irq_o == (level - 1 >= threshold), "irq_o after a pop", level - 1 >= threshold,
              irq_o);
      end
      read_expect(REG_DATA, 32'h0, "DATA of an empty FIFO");
    end
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'h1);
    apb_write(REG_IRQ_LEVEL, 32'h1, 4'h1);
  endtask

  task automatic test_data_empty();
    ps2_event_t        word;
    logic       [31:0] rdata;
    $display("%0t: test DATA on empty and a push between setup and access", $time);
    flush_fifo();
    read_expect(REG_DATA, 32'h0, "DATA on empty reads 0");
    check(fifo_regs_level == 0, "DATA on empty pops nothing", 0, fifo_regs_level);
    // Push in the setup cycle: valid only in the access phase; no pop.
    word      = ps2_event_t'($urandom);
    push_req  = 1'b1;
    push_word = word;
    @(negedge pclk);
    apb_read(REG_DATA, rdata);
    check(rdata == 0, "DATA whose setup saw empty reads 0", 0, rdata);
    check(fifo_regs_level == 1, "DATA whose setup saw empty pops nothing", 1, fifo_regs_level);
    read_expect(REG_DATA, {1'b1, 18'b0, word}, "DATA then returns the event");
    check(fifo_regs_level == 0, "DATA popped the event", 0, fifo_regs_level);
    // Push in the cycle before the setup: the setup sees it.
    word = ps2_event_t'($urandom);
    push_event(word);
    idle(1);
    read_expect(REG_DATA, {1'b1, 18'b0, word}, "DATA of an event pushed just before setup");
    check(fifo_regs_level == 0, "that read popped it", 0, fifo_regs_level);
  endtask

  task automatic test_flush();
    int unsigned count;
    $display("%0t: test FLUSH", $time);
    count = (FIFO_DEPTH < 5) ? FIFO_DEPTH : 5;
    fill_fifo(count);
    apb_write(REG_CMD, 32'hFFFF_FFFE, 4'hE);
    idle(1);
    check(fifo_regs_level == count, "CMD without pstrb[0] does not flush", count, fifo_regs_level);
    apb_write(REG_CMD, 32'h0000_0002, 4'h1);
    check(fifo_regs_level == 0, "FLUSH empties the FIFO", 0, fifo_regs_level);
    read_expect(REG_STATUS, 32'h1, "STATUS.EMPTY after FLUSH", 32'h01FF_0003);
  endtask

  task automatic test_status();
    logic [31:0] expected;
    $display("%0t: test STATUS fields", $time);
    repeat (12) begin
      clk_level_value  = 1'($urandom);
      data_level_value = 1'($urandom);
      rx_busy_value    = 1'($urandom);
      tx_busy_value    = 1'($urandom);
      flush_fifo();
      fill_fifo($urandom_range(0, 1) ? FIFO_DEPTH : $urandom_range(0, FIFO_DEPTH));
      expected = {
        7'b0,
        9'(fifo_queue.size()),
        8'b0,
        data_level_value,
        clk_level_value,
        1'b0,
        tx_busy_value,
        1'b0,
        rx_busy_value,
        fifo_queue.size() == FIFO_DEPTH,
        fifo_queue.size() == 0
      };
      read_expect(REG_STATUS, expected, "STATUS fields");
    end
    quiet_bench();
    flush_fifo();
  endtask

  task automatic test_tx_data();
    int unsigned expected_seen;
    $display("%0t: test TX_DATA", $time);
    expected_seen = tx_seen_count;
    repeat (8) begin
      apb_write(REG_TX_DATA, $urandom, 4'h1 | 4'($urandom));
      expected_seen++;
      if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 3));
    end
    apb_write(REG_TX_DATA, $urandom, 4'hE);
    read_expect(REG_TX_DATA, 32'h0, "TX_DATA reads 0");
    idle(3);
    check(tx_seen_count == expected_seen, "one transmit request per TX_DATA write", expected_seen,
          tx_seen_count);
  endtask

  // ----------------------------------------------------------- commit tests
  function automatic commit_record_t last_commit();
    return commit_log[$];
  endfunction

  // COMMIT at a chosen alignment: at_tick puts the access phase in a tick cycle
  // (the worst case for the bound, as that tick does not count).
  task automatic write_commit(input bit at_tick);
    if (at_tick) wait_before_tick();
    apb_write(REG_CMD, 32'h1 | ($urandom & 32'hFFFF_FFFC), 4'h1 | 4'($urandom));
  endtask

  task automatic check_commit_done_once(input string what);
    read_expect(REG_IRQ_STATUS, 32'h4, {"COMMIT_DONE set: ", what}, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'h4, 4'h1);
    idle(3);
    read_expect(REG_IRQ_STATUS, 32'h0, {"COMMIT_DONE set once: ", what}, 32'h4);
    read_expect(REG_STATUS, 32'h0, {"COMMIT_BUSY low after release: ", what}, 32'h28);
  endtask

  task automatic test_commit_first();
    int unsigned        holds;
    logic        [31:0] config_word;
    int unsigned        releases;
    $display("%0t: test COMMIT at idle with the boundary high (installs TIMEOUT_US 12)", $time);
    releases       = release_count;
    config_word    = random_config_word(12);
    boundary_value = 1'b1;
    apb_write(REG_IRQ_ENABLE, 32'h4, 4'h1);
    apb_write(REG_CONFIG, config_word);
    read_expect(REG_ACTIVE, CONFIG_RESET_WORD, "ACTIVE unchanged by a CONFIG write");
    holds = hold_rise_count;
    write_commit(1'b0);
    read_expect(REG_STATUS, 32'h08, "STATUS.COMMIT_BUSY in WAIT_BOUNDARY", 32'h28);
    wait_hold_rise(holds + 1);
    idle(5);
    read_expect(REG_STATUS, 32'h28, "STATUS.COMMIT_BUSY and INHIBIT in INHIBIT", 32'h28);
    read_expect(REG_ACTIVE, CONFIG_RESET_WORD, "ACTIVE unchanged during INHIBIT");
    // W1C of COMMIT_DONE in the RELEASE cycle: set wins.
    wait_until_cycle(last_hold_rise + HOLD_CYCLES);
    apb_write(REG_IRQ_STATUS, 32'h4, 4'h1);
    wait_release(releases + 1, "first commit");
    check(last_commit().start_tick == 1, "boundary already high: hold after the first tick", 1,
          last_commit().start_tick);
    check(irq_o, "irq_o from COMMIT_DONE", 1, irq_o);
    read_expect(REG_ACTIVE, model.config_word(
                model.config_write(model.reset_config(), config_word, 4'hF)),
                "ACTIVE after commit");
    check_commit_done_once("W1C in RELEASE");
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'h1);
  endtask

  task automatic test_commit_late_boundary();
    int unsigned releases;
    $display("%0t: test COMMIT with the boundary arriving late (installs TIMEOUT_US 2)", $time);
    releases       = release_count;
    boundary_value = 1'b0;
    apb_write(REG_CONFIG, random_config_word(2));
    write_commit(1'b0);
    wait_ticks(2);
    // A boundary that covers no tick is ignored.
    idle(BOUNDARY_GAP);
    boundary_value = 1'b1;
    idle(BOUNDARY_PULSE);
    boundary_value = 1'b0;
    wait_ticks(2);
    idle(BOUNDARY_LATE);
    boundary_value = 1'b1;
    wait_release(releases + 1, "late boundary");
    check(last_commit().start_tick == 5 && last_commit().start_boundary,
          "late boundary: hold after the fifth tick", 5, last_commit().start_tick);
    check_commit_done_once("late boundary");
  endtask

  task automatic test_commit_forced(input int unsigned next_timeout, input bit at_tick);
    int unsigned releases;
    int unsigned timeout;
    timeout = regs_active_cfg.timeout_us;
    $display("%0t: test COMMIT without boundary, TIMEOUT_US %0d (installs %0d)", $time, timeout,
             next_timeout);
    releases       = release_count;
    boundary_value = 1'b0;
    apb_write(REG_CONFIG, random_config_word(next_timeout));
    write_commit(at_tick);
    wait_release(releases + 1, "forced");
    check(last_commit().start_tick == timeout - 1 && !last_commit().start_boundary,
          "forced: hold after the (TIMEOUT_US - 1)-th tick", timeout - 1, last_commit().start_tick);
    check_commit_done_once("forced");
  endtask

  task automatic test_commit_join_wait();
    int unsigned        releases;
    int unsigned        timeout;
    logic        [31:0] second_word;
    $display("%0t: test COMMIT joined in WAIT_BOUNDARY", $time);
    timeout        = regs_active_cfg.timeout_us;
    releases       = release_count;
    boundary_value = 1'b0;
    apb_write(REG_CONFIG, random_config_word(timeout));
    write_commit(1'b0);
    wait_ticks(3);
    second_word = random_config_word(timeout);
    apb_write(REG_CONFIG, second_word);
    write_commit(1'b0);
    wait_release(releases + 1, "joined in WAIT_BOUNDARY");
    check(last_commit().joins == 1, "one COMMIT joined", 1, last_commit().joins);
    check(last_commit().start_tick == timeout - 1, "a joined COMMIT does not restart the wait",
          timeout - 1, last_commit().start_tick);
    read_expect(REG_ACTIVE, model.config_word(model.shadow), "ACTIVE takes the later shadow");
    check_commit_done_once("joined in WAIT_BOUNDARY");
    idle(2000);
    check(release_count == releases + 1, "no second commit after a join", releases + 1,
          release_count);
  endtask

  task automatic test_commit_join_inhibit();
    int unsigned        holds;
    int unsigned        releases;
    int unsigned        timeout;
    logic        [31:0] late_word;
    $display("%0t: test COMMIT joined in INHIBIT, CONFIG written in the SWAP cycle", $time);
    timeout        = regs_active_cfg.timeout_us;
    releases       = release_count;
    boundary_value = 1'b1;
    apb_write(REG_CONFIG, random_config_word(timeout));
    holds = hold_rise_count;
    write_commit(1'b0);
    wait_hold_rise(holds + 1);
    idle($urandom_range(10, HOLD_CYCLES / 2));
    apb_write(REG_CONFIG, random_config_word(timeout));
    write_commit(1'b0);
    // A CONFIG write whose access phase is the SWAP cycle lands after the copy.
    late_word = random_config_word(timeout);
    wait_until_cycle(last_hold_rise + HOLD_CYCLES - 1);
    apb_write(REG_CONFIG, late_word);
    wait_release(releases + 1, "joined in INHIBIT");
    check(last_commit().joins == 1, "one COMMIT joined in INHIBIT", 1, last_commit().joins);
    read_expect(REG_CONFIG, model.config_word(model.config_write(model.shadow, late_word, 4'hF)),
                "CONFIG holds the word written in the SWAP cycle");
    check_commit_done_once("joined in INHIBIT");
  endtask

  task automatic test_commit_join_swap();
    int unsigned holds;
    int unsigned releases;
    int unsigned timeout;
    $display("%0t: test COMMIT written in SWAP joins", $time);
    timeout        = regs_active_cfg.timeout_us;
    releases       = release_count;
    boundary_value = 1'b1;
    apb_write(REG_CONFIG, random_config_word(timeout));
    holds = hold_rise_count;
    write_commit(1'b0);
    wait_hold_rise(holds + 1);
    wait_until_cycle(last_hold_rise + HOLD_CYCLES - 1);
    apb_write(REG_CMD, 32'h1, 4'h1);
    wait_release(releases + 1, "joined in SWAP");
    check(last_commit().joins == 1, "COMMIT in SWAP joined", 1, last_commit().joins);
    check_commit_done_once("joined in SWAP");
    idle(1000);
    check(release_count == releases + 1 && !regs_rx_inhibit, "no new commit after a join in SWAP",
          releases + 1, release_count);
  endtask

  task automatic test_commit_in_release();
    int unsigned holds;
    int unsigned releases;
    int unsigned timeout;
    $display("%0t: test COMMIT written in RELEASE starts a new commit (with FLUSH)", $time);
    timeout        = regs_active_cfg.timeout_us;
    releases       = release_count;
    boundary_value = 1'b1;
    apb_write(REG_CONFIG, random_config_word(timeout));
    holds = hold_rise_count;
    write_commit(1'b0);
    wait_hold_rise(holds + 1);
    fill_fifo(4);
    apb_write(REG_CONFIG, random_config_word(timeout));
    wait_until_cycle(last_hold_rise + HOLD_CYCLES);
    apb_write(REG_CMD, 32'h3, 4'h1);
    check(fifo_regs_level == 0, "FLUSH with COMMIT", 0, fifo_regs_level);
    wait_release(releases + 2, "COMMIT in RELEASE");
    check(commit_log[$-1].joins == 0 && last_commit().write_cycle == commit_log[$-1].release_cycle,
          "COMMIT in RELEASE opened a new commit", commit_log[$-1].release_cycle,
          last_commit().write_cycle);
    check_commit_done_once("two commits");
  endtask

  task automatic test_commit_fifo_full();
    int unsigned        releases;
    int unsigned        timeout;
    logic        [31:0] config_word;
    $display("%0t: test COMMIT with the FIFO full", $time);
    timeout        = regs_active_cfg.timeout_us;
    releases       = release_count;
    boundary_value = 1'b1;
    fill_fifo(FIFO_DEPTH);
    bg_enable    = 1'b1;
    bg_push_odds = 30;
    config_word  = random_config_word(timeout);
    apb_write(REG_CONFIG, config_word);
    write_commit(1'b1);
    wait_release(releases + 1, "FIFO full");
    read_expect(REG_ACTIVE, model.config_word(
                model.config_write(model.reset_config(), config_word, 4'hF)),
                "ACTIVE after a commit at full");
    read_expect(REG_STATUS, 32'h2, "FIFO still full", 32'h2);
    quiet_bench();
    boundary_value = 1'b1;
    apb_write(REG_IRQ_STATUS, 32'h1F, 4'h1);
    flush_fifo();
  endtask

  // Random register traffic, with extra COMMITs, while a commit runs.
  task automatic test_commit_random_traffic();
    int unsigned releases;
    longint      start;
    $display("%0t: test random traffic during a commit", $time);
    releases        = release_count;
    bg_enable       = 1'b1;
    bg_push_odds    = 60;
    levels_forced   = 1'b0;
    boundary_forced = 1'b0;
    write_commit(1'b0);
    while (release_count == releases) test_random_registers(50, 1'b1);
    quiet_bench();
    boundary_value = 1'b1;
    start          = cyc;
    while (seq_open && cyc - start < 1_500_000) @(negedge pclk);
    check(!seq_open, "commits of the random traffic released", 0, seq_open);
    idle(5);
    apb_write(REG_IRQ_STATUS, 32'h1F, 4'h1);
    flush_fifo();
  endtask

  task automatic test_reset_in_operation();
    int unsigned        holds;
    logic        [31:0] rdata;
    logic               err;
    $display("%0t: test reset in operation (during INHIBIT, mid-transfer)", $time);
    boundary_value = 1'b1;
    apb_write(REG_IRQ_ENABLE, 32'h3F, 4'h1);
    apb_write(REG_CONFIG, random_config_word(5));
    holds = hold_rise_count;
    write_commit(1'b0);
    wait_hold_rise(holds + 1);
    fill_fifo(3);
    idle($urandom_range(1, HOLD_CYCLES / 4));
    // Setup phase of a write, then reset in what would be its access phase.
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = REG_CONFIG;
    pwdata  = $urandom;
    pstrb   = 4'hF;
    @(negedge pclk);
    presetn = 1'b0;
    psel    = 1'b0;
    #1;
    check(
      !regs_frontend_req.clk_low && !regs_rx_inhibit && !irq_o && !pready && !pslverr &&
          prdata == 0,
      "outputs in reset", 0, {
      regs_frontend_req.clk_low, regs_rx_inhibit, irq_o, pready, pslverr, prdata != 0});
    check(regs_active_cfg == model.reset_config(), "ACTIVE in reset", model.reset_config(),
          regs_active_cfg);
    idle(3);
    presetn = 1'b1;
    idle(2);
    test_reset_values();
  endtask

  // GLITCH_LEN just below, at and above GLITCH_MAX and at 255, and IRQ_LEVEL
  // around FIFO_DEPTH, with random strobes: each field is the byte-lane merge
  // of the old value and the write, then clamped as its table says.
  task automatic test_limit_clamps();
    int unsigned        glitch_values   [4];
    int unsigned        level_values    [7];
    logic        [ 7:0] glitch_expected;
    logic        [ 8:0] level_expected;
    logic        [31:0] wdata;
    logic        [ 3:0] strb;
    $display("%0t: test GLITCH_LEN clamp at GLITCH_MAX %0d, IRQ_LEVEL clamp at FIFO_DEPTH %0d",
             $time, GLITCH_MAX, FIFO_DEPTH);
    glitch_values = '{GLITCH_MAX - 1, GLITCH_MAX, GLITCH_MAX + 1, 255};
    foreach (glitch_values[index]) begin
      // GLITCH_MAX - 1 below 0 and GLITCH_MAX + 1 above 255 cannot be written.
      if (glitch_values[index] > 255) continue;
      for (int unsigned pass = 0; pass < 3; pass++) begin
        apb_write(REG_CONFIG, 32'h0, 4'h2);
        glitch_expected = 8'h00;
        read_expect(REG_CONFIG, 32'h0, "GLITCH_LEN lane written 0", 32'h0000_FF00);
        wdata       = $urandom;
        wdata[15:8] = 8'(glitch_values[index]);
        strb        = 4'($urandom);
        // First pass always writes the lane; the others leave it to chance.
        if (pass == 0) strb[1] = 1'b1;
        apb_write(REG_CONFIG, wdata, strb);
        if (strb[1]) begin
          glitch_expected = (glitch_values[index] > GLITCH_MAX) ? 8'(GLITCH_MAX) :
              8'(glitch_values[index]);
        end
        read_expect(REG_CONFIG, {16'h0, glitch_expected, 8'h0}, $sformatf(
                    "GLITCH_LEN after a write of %0d with pstrb %b", glitch_values[index], strb),
                    32'h0000_FF00);
        // A write without the lane keeps the clamped value.
        wdata       = $urandom;
        wdata[15:8] = 8'h00;
        apb_write(REG_CONFIG, wdata, 4'($urandom) & 4'b1101);
        read_expect(REG_CONFIG, {16'h0, glitch_expected, 8'h0},
                    "GLITCH_LEN kept by a write without its lane", 32'h0000_FF00);
      end
    end

    level_values = '{0, 1, FIFO_DEPTH - 1, FIFO_DEPTH, FIFO_DEPTH + 1, 9'h100, 9'h1FF};
    apb_write(REG_IRQ_LEVEL, 32'h1, 4'h3);
    level_expected = 9'd1;
    foreach (level_values[index]) begin
      for (int unsigned pass = 0; pass < 3; pass++) begin
        wdata      = $urandom;
        wdata[8:0] = 9'(level_values[index]);
        strb       = 4'($urandom);
        if (pass == 0) strb[1:0] = 2'b11;
        apb_write(REG_IRQ_LEVEL, wdata, strb);
        if (strb[0]) level_expected[7:0] = wdata[7:0];
        if (strb[1]) level_expected[8] = wdata[8];
        if (level_expected == 9'd0) level_expected = 9'd1;
        else if (level_expected > FIFO_DEPTH) level_expected = 9'(FIFO_DEPTH);
        read_expect(REG_IRQ_LEVEL, {23'h0, level_expected}, $sformatf(
                    "IRQ_LEVEL after a write of 0x%03h with pstrb %b", wdata[8:0], strb));
      end
    end
    apb_write(REG_IRQ_LEVEL, 32'h1, 4'h1);
    read_expect(REG_IRQ_LEVEL, 32'h1, "IRQ_LEVEL restored to 1");
  endtask

  // A commit installs the clamped length: ACTIVE and the front end's port
  // go from GLITCH_LEN 0 to GLITCH_MAX after a write of 255.
  task automatic test_commit_glitch_clamp();
    int unsigned releases;
    $display("%0t: test COMMIT of a GLITCH_LEN write of 255 over an ACTIVE length of 0", $time);
    check(regs_active_cfg.glitch_len == 8'h00, "ACTIVE.GLITCH_LEN 0 before the clamp commit", 0,
          regs_active_cfg.glitch_len);
    releases       = release_count;
    boundary_value = 1'b1;
    apb_write(REG_CONFIG, 32'h0000_FF00 | ($urandom & 32'hFFFF_00FF), 4'h2 | 4'($urandom));
    write_commit(1'b0);
    wait_release(releases + 1, "GLITCH_LEN 255");
    check(regs_active_cfg.glitch_len == 8'(GLITCH_MAX),
          "ACTIVE.GLITCH_LEN after a commit of 255 is GLITCH_MAX", GLITCH_MAX,
          regs_active_cfg.glitch_len);
    read_expect(REG_ACTIVE, {16'h0, 8'(GLITCH_MAX), 8'h0}, "ACTIVE.GLITCH_LEN reads GLITCH_MAX",
                32'h0000_FF00);
    check_commit_done_once("GLITCH_LEN clamp");
  endtask

  // Reset while a COMMIT waits for its boundary, at a random point of a
  // cycle: the pending commit is dropped (no hold when the boundary comes,
  // none at its forced tick), the registers read their reset values, and a
  // normal commit then completes with the reset TIMEOUT_US.
  task automatic test_reset_in_wait_boundary();
    int unsigned        holds;
    int unsigned        releases;
    int unsigned        wait_timeout;
    int unsigned        delay;
    bit                 forced;
    int unsigned        expected_tick;
    logic        [31:0] config_word;
    $display("%0t: test reset in WAIT_BOUNDARY, then a commit", $time);
    // A short ACTIVE timeout first, so the dropped commit's forced tick comes soon.
    wait_timeout   = $urandom_range(6, 12);
    releases       = release_count;
    boundary_value = 1'b1;
    apb_write(REG_CONFIG, random_config_word(wait_timeout));
    write_commit(1'b0);
    wait_release(releases + 1, "short timeout before the reset");
    check_commit_done_once("short timeout before the reset");

    boundary_value = 1'b0;
    flush_fifo();
    apb_write(REG_IRQ_ENABLE, 32'h3F, 4'h1);
    apb_write(REG_IRQ_LEVEL, 32'h2, 4'h3);
    apb_write(REG_CONFIG, random_config_word($urandom_range(2, 65535)));
    fill_fifo(2);
    check(irq_o, "irq_o from FIFO_LEVEL before the reset", 1, irq_o);
    holds = hold_rise_count;
    write_commit(1'b0);
    // At least two ticks before the forced one, then less than a tick more.
    wait_ticks($urandom_range(0, wait_timeout - 3));
    read_expect(REG_STATUS, 32'h08, "COMMIT_BUSY, no INHIBIT before the reset", 32'h28);
    idle($urandom_range(0, CLK_MHZ - 4));
    check(hold_rise_count == holds && seq_open && seq_waiting,
          "the COMMIT still waits for its boundary at the reset", 1, seq_open && seq_waiting);
    // Asynchronous to pclk: anywhere in the cycle except on the rising edge.
    delay = $urandom_range(1, 8);
    if (delay >= 5) delay++;
    repeat (delay) #1;
    presetn = 1'b0;
    #0.5;
    check(
      !regs_frontend_req.clk_low && !regs_rx_inhibit && !irq_o && !pready && !pslverr &&
          prdata == 0,
      "outputs in a reset during WAIT_BOUNDARY", 0, {
      regs_frontend_req.clk_low, regs_rx_inhibit, irq_o, pready, pslverr, prdata != 0});
    check(regs_active_cfg == model.reset_config(), "ACTIVE in a reset during WAIT_BOUNDARY",
          model.reset_config(), regs_active_cfg);
    @(negedge pclk);
    idle($urandom_range(1, 3));
    presetn = 1'b1;
    idle(2);
    test_reset_values();

    // The dropped commit never holds the line: not on a boundary, not at
    // the tick where it would have been forced.
    boundary_value = 1'b1;
    wait_ticks(wait_timeout + 2);
    check(hold_rise_count == holds, "no hold from the COMMIT dropped by the reset", holds,
          hold_rise_count);
    read_expect(REG_STATUS, 32'h0, "COMMIT_BUSY low after the reset", 32'h28);

    // Forced at the reset TIMEOUT_US where that wait is short, else on the
    // first tick's boundary; GLITCH_LEN 0, for the clamp commit that follows.
    forced            = (longint'(TIMEOUT_US) * CLK_MHZ <= FORCED_AFTER_RESET_CYCLES);
    expected_tick     = forced ? TIMEOUT_US - 1 : 1;
    boundary_value    = !forced;
    config_word       = random_config_word(wait_timeout);
    config_word[15:8] = 8'h00;
    apb_write(REG_CONFIG, config_word);
    releases = release_count;
    write_commit(1'b0);
    wait_release(releases + 1, "commit after a reset in WAIT_BOUNDARY");
    check(last_commit().timeout == TIMEOUT_US,
          "commit after a reset in WAIT_BOUNDARY: reset TIMEOUT_US", TIMEOUT_US,
          last_commit().timeout);
    check(last_commit().start_tick == expected_tick && last_commit().start_boundary == !forced,
          forced ? "forced commit after the reset: hold after the (TIMEOUT_US - 1)-th tick" :
              "commit after the reset: hold after the first tick",
          expected_tick, last_commit().start_tick);
    read_expect(REG_ACTIVE, model.config_word(
                model.config_write(model.reset_config(), config_word, 4'hF)),
                "ACTIVE after the commit that follows the reset");
    check_commit_done_once("after a reset in WAIT_BOUNDARY");
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    // Make sure the first reset is an edge, whatever the initial value.
    done            = 1'b0;
    errors          = 0;
    checks          = 0;
    presetn         = 1'b1;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    cyc             = 0;
    error_count     = 0;
    check_count     = 0;
    push_req        = 1'b0;
    push_word       = '0;
    tx_done_req     = 1'b0;
    tx_error_req    = 1'b0;
    bg_push_odds    = 40;
    hold_rise_count = 0;
    release_count   = 0;
    last_hold_rise  = 0;
    last_tick_cycle = -1000;
    swap_cycle      = -10;
    worst_bound     = -1;
    worst_limit     = 0;
    worst_target    = 1;
    tx_latency      = -1;
    tx_seen_count   = 0;
    seq_open        = 1'b0;
    seq_waiting     = 1'b0;
    quiet_bench();
    $timeformat(-9, 0, " ns", 0);
    wait (start);
    $display("%0t: bench %s: CLK_MHZ %0d, FIFO_DEPTH %0d, GLITCH_MAX %0d, TIMEOUT_US %0d,", $time,
             BENCH_NAME, CLK_MHZ, FIFO_DEPTH, GLITCH_MAX, TIMEOUT_US);
    $display("    INHIBIT_US %0d, SYNC_STAGES %0d, APB_ADDR_WIDTH %0d", INHIBIT_US, SYNC_STAGES,
             APB_ADDR_WIDTH);
    #1 presetn = 1'b0;
    @(negedge pclk);
    apply_reset(4);
    idle(2);

    test_reset_values();
    // Its expected words are those of the default GLITCH_MAX and FIFO_DEPTH.
    if (GLITCH_MAX == 255 && FIFO_DEPTH == 16) test_clamps();
    test_limit_clamps();
    test_read_only_writes();
    test_unmapped();
    test_w1c();
    test_fifo_level_irq();
    test_data_empty();
    test_flush();
    test_tx_data();
    test_status();

    bg_enable     = 1'b1;
    bg_push_odds  = 40;
    levels_forced = 1'b0;
    test_random_registers(3000, 1'b0);
    quiet_bench();
    apb_write(REG_IRQ_STATUS, 32'h1F, 4'h1);
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'h1);
    flush_fifo();

    test_commit_first();
    test_commit_late_boundary();
    test_commit_forced(5, 1'b1);
    test_commit_forced($urandom_range(3, 10), 1'b1);
    test_commit_forced(12, 1'b0);
    test_commit_join_wait();
    test_commit_join_inhibit();
    test_commit_join_swap();
    test_commit_in_release();
    test_commit_fifo_full();
    test_commit_random_traffic();
    test_reset_in_operation();
    apb_write(REG_CONFIG, random_config_word(8));
    boundary_value = 1'b1;
    write_commit(1'b0);
    wait_release(release_count + 1, "commit after reset");
    check(last_commit().timeout == TIMEOUT_US && last_commit().start_tick == 1,
          "commit after reset uses the reset TIMEOUT_US", TIMEOUT_US, last_commit().timeout);
    test_reset_in_wait_boundary();
    test_commit_glitch_clamp();
    idle(10);

    $display("bench %s: commits: %0d; worst measured %0d cycles, spec bound %0d cycles",
             BENCH_NAME, commit_log.size(), worst_bound, worst_limit);
    $display("target (TIMEOUT_US + INHIBIT_US) x CLK_MHZ = %0d cycles: worst at %0.4f of it",
             worst_target, real'(worst_bound) / real'(worst_target));
    check(commit_log.size() >= 16, "commits completed", 16, commit_log.size());
    if (tx_latency == 0)
      $display("transmit requests seen: %0d, in the access phase", tx_seen_count);
    else
      $display("transmit requests seen: %0d, in the cycle after the access phase", tx_seen_count);
    $display("bench %s: checks: %0d, errors: %0d, cycles: %0d", BENCH_NAME, check_count,
             error_count, cyc);
    errors = error_count;
    checks = check_count;
    done   = 1'b1;
  end

endmodule
