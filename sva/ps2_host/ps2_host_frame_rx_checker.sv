// Bound assertions for ps2_host_frame_rx: no byte strobe while held or
// disabled, at most one strobe per armed start, the timeout against the stop
// edge on the expiring tick, the re-arm cycle, legal states, busy and
// boundary consistent with the state, the post-stop guard, known outputs.
module ps2_host_frame_rx_checker
  import ps2_host_pkg::*;
(
  input logic                pclk,
  input logic                presetn,
  input line_status_t        frontend_line_status,
  input logic                regs_rx_enable,
  input logic         [15:0] regs_rx_timeout_us,
  input logic                regs_rx_inhibit,
  input logic                tx_rx_inhibit,
  input rx_byte_t            rx_parser_byte,
  input logic                rx_regs_busy,
  input logic                rx_regs_boundary,
  input logic                rx_regs_guard,
  input rx_state_e           state_q,
  input logic                guard_q
);

  localparam logic [3:0] EDGE_START = 4'd1;
  localparam logic [3:0] EDGES_BEFORE_STOP = 4'd10;

  // The frame's own timeout count and edge count, kept here from the
  // specification: loaded in every cycle outside RX_FRAME, so the start edge's
  // cycle loads ACTIVE.TIMEOUT_US; decremented on each tick inside the frame.
  logic [15:0] frame_ticks_left_q;
  logic [ 3:0] frame_edges_q;
  logic        frame_expiring;
  logic        frame_stop_edge;
  logic        rx_released;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      frame_ticks_left_q <= '0;
      frame_edges_q      <= '0;
    end else if (state_q != RX_FRAME) begin
      frame_ticks_left_q <= regs_rx_timeout_us;
      frame_edges_q      <= EDGE_START;
    end else begin
      if (frontend_line_status.us_tick && frame_ticks_left_q != '0) begin
        frame_ticks_left_q <= frame_ticks_left_q - 16'd1;
      end
      if (frontend_line_status.clk_fall) begin
        frame_edges_q <= frame_edges_q + 4'd1;
      end
    end
  end

  assign frame_expiring = state_q == RX_FRAME && frontend_line_status.us_tick &&
      frame_ticks_left_q == '0;
  assign frame_stop_edge = state_q == RX_FRAME && frontend_line_status.clk_fall &&
      frame_edges_q == EDGES_BEFORE_STOP;
  assign rx_released = regs_rx_enable && !regs_rx_inhibit && !tx_rx_inhibit;

  // Post-stop guard, kept from the specification: a stop edge is the fall of
  // edge 11 taken in RX_FRAME with no hold and the receiver enabled. The
  // quiet count is loaded while the clock is low and counts ticks while it is
  // high; the guard count is loaded at the stop edge and counts ticks while
  // the guard is set. A tick ends the guard once the clock has been high
  // POST_STOP_US ticks or on the GUARD_MAX_US-th tick after the stop edge.
  localparam int unsigned QUIET_AFTER_POST_STOP = LINE_QUIET_US - POST_STOP_US;

  logic       stop_edge_taken;
  logic [7:0] quiet_left_q;
  logic [7:0] guard_left_q;
  logic       guard_expected_q;
  logic       guard_ending;

  assign stop_edge_taken = frame_stop_edge && rx_released;
  assign guard_ending = guard_expected_q && frontend_line_status.us_tick &&
      (quiet_left_q <= 8'(QUIET_AFTER_POST_STOP) || guard_left_q == 8'd1);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      quiet_left_q     <= 8'(LINE_QUIET_US);
      guard_left_q     <= '0;
      guard_expected_q <= 1'b0;
    end else begin
      if (!frontend_line_status.clk_level) quiet_left_q <= 8'(LINE_QUIET_US);
      else if (frontend_line_status.us_tick && quiet_left_q != '0)
        quiet_left_q <= quiet_left_q - 8'd1;
      if (stop_edge_taken) begin
        guard_left_q     <= 8'(GUARD_MAX_US);
        guard_expected_q <= 1'b1;
      end else begin
        if (guard_expected_q && frontend_line_status.us_tick && guard_left_q != '0) begin
          guard_left_q <= guard_left_q - 8'd1;
        end
        if (guard_ending) guard_expected_q <= 1'b0;
      end
    end
  end

  // Re-arm: RX_WAIT_QUIET, released, is RX_IDLE in the next cycle exactly
  // when the quiet count kept here is at or below LINE_QUIET_US -
  // REARM_QUIET_US (REARM_QUIET_US ticks of high clock), and stays otherwise;
  // a hold, then a disable, takes priority.
  localparam int unsigned QUIET_REARM = LINE_QUIET_US - REARM_QUIET_US;

  logic rearm_due;

  assign rearm_due = quiet_left_q <= 8'(QUIET_REARM);

  a_rearm_at_level :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_WAIT_QUIET && rx_released && rearm_due |=> state_q == RX_IDLE)
  else $error("RX_WAIT_QUIET not re-armed with the quiet count at or below the re-arm level");

  a_rearm_not_above_level :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_WAIT_QUIET && rx_released && !rearm_due |=> state_q == RX_WAIT_QUIET)
  else $error("RX_WAIT_QUIET left for state %0d above the re-arm level", state_q);

  a_wait_quiet_held :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_WAIT_QUIET && (regs_rx_inhibit || tx_rx_inhibit) |=> state_q == RX_HELD)
  else $error("RX_WAIT_QUIET with the hold high, next state %0d", state_q);

  a_wait_quiet_disabled :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_WAIT_QUIET && !regs_rx_inhibit && !tx_rx_inhibit && !regs_rx_enable |=>
      state_q == RX_OFF)
  else $error("RX_WAIT_QUIET disabled, next state %0d", state_q);

  // A falling clock edge taken in RX_IDLE (a start edge) since the last strobe:
  // every strobe ends the frame that such an edge began.
  logic start_seen_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      start_seen_q <= 1'b0;
    end else if (state_q == RX_IDLE && frontend_line_status.clk_fall) begin
      start_seen_q <= 1'b1;
    end else if (rx_parser_byte.valid) begin
      start_seen_q <= 1'b0;
    end
  end

  // The strobe is registered: the cycle that decided it had the hold low and
  // the receiver enabled.
  a_no_strobe_when_held :
  assert property (@(posedge pclk) disable iff (!presetn) rx_parser_byte.valid |-> $past(
    !regs_rx_inhibit && !tx_rx_inhibit && regs_rx_enable
  ))
  else $error("rx_parser_byte.valid after a cycle with the hold high or the receiver disabled");

  a_no_strobe_in_held_or_off :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_parser_byte.valid |-> state_q != RX_HELD && state_q != RX_OFF)
  else $error("rx_parser_byte.valid in state %0d", state_q);

  a_one_strobe_per_frame :
  assert property (@(posedge pclk) disable iff (!presetn) rx_parser_byte.valid |-> start_seen_q)
  else $error("rx_parser_byte.valid without a start edge taken since the last strobe");

  // A fall on edges 2 .. 10 in the expiring cycle does not delay the timeout.
  a_timeout_on_expiring_tick :
  assert property (@(posedge pclk) disable iff (!presetn)
    frame_expiring && !frame_stop_edge && rx_released |=>
      rx_parser_byte.valid && rx_parser_byte.error && rx_parser_byte.cause == CAUSE_TIMEOUT &&
      rx_parser_byte.data == 8'h00 && state_q == RX_WAIT_QUIET)
  else $error("expiring tick in RX_FRAME without a TIMEOUT strobe and RX_WAIT_QUIET next");

  a_stop_edge_beats_timeout :
  assert property (@(posedge pclk) disable iff (!presetn)
    frame_stop_edge && rx_released |=>
      rx_parser_byte.valid && !(rx_parser_byte.error && rx_parser_byte.cause == CAUSE_TIMEOUT))
  else $error("stop edge gave no byte or a TIMEOUT");

  a_timeout_only_on_expiry :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_parser_byte.valid && rx_parser_byte.error && rx_parser_byte.cause == CAUSE_TIMEOUT |->
      $past(
    frame_expiring && !frame_stop_edge
  ))
  else $error("TIMEOUT strobe not one cycle after the expiring tick of a frame");

  a_strobe_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_parser_byte.valid |=> !rx_parser_byte.valid)
  else $error("rx_parser_byte.valid high two cycles in a row");

  a_strobe_after_edge_or_tick :
  assert property (@(posedge pclk) disable iff (!presetn) rx_parser_byte.valid |-> $past(
    frontend_line_status.clk_fall || frontend_line_status.us_tick
  ))
  else $error("rx_parser_byte.valid not one cycle after a clock fall or a tick");

  a_state_legal :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q inside {RX_OFF, RX_WAIT_QUIET, RX_WAIT_HIGH, RX_IDLE, RX_FRAME, RX_HELD})
  else $error("illegal receiver state %0d", state_q);

  a_busy_is_frame :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_busy == (state_q == RX_FRAME))
  else $error("rx_regs_busy %0d in state %0d", rx_regs_busy, state_q);

  a_boundary_outside_frame :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_boundary |-> state_q != RX_FRAME)
  else $error("rx_regs_boundary inside a frame");

  a_boundary_needs_high_clock :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_boundary |-> $past(
    frontend_line_status.clk_level
  ))
  else $error("rx_regs_boundary right after a cycle with the clock low");

  a_guard_not_with_boundary :
  assert property (@(posedge pclk) disable iff (!presetn) !(rx_regs_guard && rx_regs_boundary))
  else $error("rx_regs_guard and rx_regs_boundary high together");

  a_guard_rises_at_stop_edge :
  assert property (@(posedge pclk) disable iff (!presetn) rx_regs_guard && !$past(
    rx_regs_guard
  ) |-> stop_edge_taken)
  else $error("rx_regs_guard rose without a stop edge in this cycle");

  // Two properties rather than one with ##1, which Verilator builds as a
  // state machine that queries the assertion controls every cycle.
  a_guard_at_stop_edge :
  assert property (@(posedge pclk) disable iff (!presetn) stop_edge_taken |-> rx_regs_guard)
  else $error("stop edge without the guard in its cycle");

  a_guard_q_after_stop_edge :
  assert property (@(posedge pclk) disable iff (!presetn) stop_edge_taken |=> guard_q)
  else $error("stop edge without guard_q in the next cycle");

  a_guard_is_flop_or_edge :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_regs_guard == (guard_q || stop_edge_taken))
  else $error("rx_regs_guard is not guard_q OR the stop edge");

  a_guard_kept :
  assert property (@(posedge pclk) disable iff (!presetn) guard_q && !guard_ending |=> guard_q)
  else $error("guard ended before POST_STOP_US ticks of high clock and GUARD_MAX_US ticks");

  a_guard_ends :
  assert property (@(posedge pclk) disable iff (!presetn)
    guard_q && guard_ending && !stop_edge_taken |=> !guard_q)
  else $error("guard not ended after POST_STOP_US ticks of high clock or GUARD_MAX_US ticks");

  a_guard_matches_model :
  assert property (@(posedge pclk) disable iff (!presetn) guard_q == guard_expected_q)
  else $error("guard_q %0d, the specification's guard %0d", guard_q, guard_expected_q);

  // From the second edge inside reset (as in a_reset_values).
  a_guard_reset :
  assert property (@(posedge pclk) !presetn |=> presetn || (!guard_q && !rx_regs_guard))
  else $error("guard high in reset");

  a_outputs_known :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown(
    {rx_parser_byte.valid, rx_regs_busy, rx_regs_boundary, state_q}
  ) && (!rx_parser_byte.valid || !$isunknown(
    rx_parser_byte
  )))
  else $error("receiver output unknown out of reset");

  // Checked from the second edge inside reset, when every flop has seen it:
  // an edge in reset that follows one in reset (written with |=>, not as the
  // sequence !presetn ##1 !presetn, which Verilator builds as a state
  // machine that queries the assertion controls every cycle).
  a_reset_values :
  assert property (@(posedge pclk)
    !presetn |=> presetn || (!rx_parser_byte.valid && !rx_regs_busy && state_q == RX_OFF))
  else
    $error(
      "receiver in reset: valid %0d busy %0d state %0d", rx_parser_byte.valid, rx_regs_busy, state_q
    );

  // ----------------------------------------------- counterparts of the proof
  // Properties of the formal proof (the specification's Formal proofs) that
  // the assertions above do not state: a strobe needs a start edge since the
  // last strobe, hold or disable (a cut frame emits nothing), the strobe's
  // next state, the boundary exactly, and the quiet, guard and edge counts
  // against the ones kept here (internal state, read by upward name).
  logic start_open_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) start_open_q <= 1'b0;
    else if (rx_released && state_q == RX_IDLE && frontend_line_status.clk_fall)
      start_open_q <= 1'b1;
    else if (rx_parser_byte.valid || !rx_released) start_open_q <= 1'b0;
  end

  a_strobe_needs_unheld_start :
  assert property (@(posedge pclk) disable iff (!presetn) rx_parser_byte.valid |-> start_open_q)
  else $error("rx_parser_byte.valid without a start edge since the last strobe, hold or disable");

  a_strobe_next_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_parser_byte.valid |-> state_q inside {RX_IDLE, RX_WAIT_QUIET})
  else $error("rx_parser_byte.valid with state %0d", state_q);

  a_frame_has_start :
  assert property (@(posedge pclk) disable iff (!presetn) state_q == RX_FRAME |-> start_open_q)
  else $error("RX_FRAME without a start edge since the last strobe, hold or disable");

  a_boundary_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    rx_regs_boundary == (quiet_left_q == '0 && state_q != RX_FRAME))
  else
    $error(
      "rx_regs_boundary %0d with quiet count %0d in state %0d",
      rx_regs_boundary,
      quiet_left_q,
      state_q
    );

  a_quiet_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    8'(ps2_host_frame_rx.quiet_count_q) == quiet_left_q)
  else $error("quiet counter %0d, expected %0d", ps2_host_frame_rx.quiet_count_q, quiet_left_q);

  a_guard_count_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    guard_q |-> ps2_host_frame_rx.guard_count_q == guard_left_q && guard_left_q != '0 &&
      quiet_left_q >= 8'(QUIET_AFTER_POST_STOP))
  else
    $error(
      "guard counter %0d, expected %0d, quiet %0d",
      ps2_host_frame_rx.guard_count_q,
      guard_left_q,
      quiet_left_q
    );

  a_frame_edges_model :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == RX_FRAME |-> 4'd11 - frame_edges_q == ps2_host_frame_rx.edges_left_q)
  else $error("edge counter %0d after %0d edges", ps2_host_frame_rx.edges_left_q, frame_edges_q);

endmodule

bind ps2_host_frame_rx ps2_host_frame_rx_checker u_frame_rx_checker (
  .pclk                (pclk),
  .presetn             (presetn),
  .frontend_line_status(frontend_line_status),
  .regs_rx_enable      (regs_rx_enable),
  .regs_rx_timeout_us  (regs_rx_timeout_us),
  .regs_rx_inhibit     (regs_rx_inhibit),
  .tx_rx_inhibit       (tx_rx_inhibit),
  .rx_parser_byte      (rx_parser_byte),
  .rx_regs_busy        (rx_regs_busy),
  .rx_regs_boundary    (rx_regs_boundary),
  .rx_regs_guard       (rx_regs_guard),
  .state_q             (state_q),
  .guard_q             (guard_q)
);
