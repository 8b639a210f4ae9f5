// Proof properties of ps2_host_frame_rx (SymbiYosys, k-induction): at most
// one byte strobe per frame, none while held or disabled, the re-arm cycle,
// and the boundary and post-stop guard outputs as the specification defines.
module ps2_host_frame_rx_formal
  import ps2_host_pkg::*;
(
  input logic               pclk,
  input logic               presetn,
  input line_status_t       frontend_line_status,
  input logic               regs_rx_enable,
  input logic               regs_rx_inhibit,
  input logic               tx_rx_inhibit,
  input rx_byte_t           rx_parser_byte,
  input logic               rx_regs_busy,
  input logic               rx_regs_boundary,
  input logic               rx_regs_guard,
  input rx_state_e          state_q,
  input logic               guard_q,
  input logic         [7:0] guard_count_q,
  input logic         [6:0] quiet_count_q,
  input logic         [3:0] edges_left_q
);

  localparam int unsigned EDGES_BEFORE_STOP = 10;
  localparam int unsigned FRAME_EDGES = 11;
  localparam int unsigned QUIET_AFTER_POST_STOP = LINE_QUIET_US - POST_STOP_US;
  localparam int unsigned QUIET_REARM = LINE_QUIET_US - REARM_QUIET_US;

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  logic us_tick;
  logic clk_fall;
  logic clk_level;

  assign us_tick   = frontend_line_status.us_tick;
  assign clk_fall  = frontend_line_status.clk_fall;
  assign clk_level = frontend_line_status.clk_level;

  // The front end's guarantee (its own proof): a fall strobe comes in the
  // first cycle the filtered clock shows low.
  logic clk_level_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) clk_level_prev_q <= 1'b1;
    else clk_level_prev_q <= clk_level;
  end

  always_comb if (clk_fall) assume (!clk_level && clk_level_prev_q);

  // ---------------------------------------------------- the specification's model
  // A start edge is a fall taken armed (RX_IDLE) with the receiver released;
  // a hold or a disable drops the frame it began. The stop edge is the
  // frame's eleventh fall. Quiet, guard count and guard as the
  // specification's post-stop guard section gives them.
  logic       released;
  logic       start_edge;
  logic       stop_edge;
  logic       start_seen_q;
  logic [3:0] frame_edges_q;
  logic [6:0] quiet_q;
  logic [7:0] guard_left_q;
  logic       guard_expected_q;
  logic       guard_ending;

  assign released = regs_rx_enable && !regs_rx_inhibit && !tx_rx_inhibit;
  assign start_edge = released && (state_q == RX_IDLE) && clk_fall;
  assign stop_edge    = released && (state_q == RX_FRAME) && clk_fall &&
      (int'(frame_edges_q) == EDGES_BEFORE_STOP);
  assign guard_ending = guard_expected_q && us_tick &&
      ((int'(quiet_q) <= QUIET_AFTER_POST_STOP) || (guard_left_q == 8'd1));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      start_seen_q     <= 1'b0;
      frame_edges_q    <= 4'd1;
      quiet_q          <= 7'(LINE_QUIET_US);
      guard_left_q     <= '0;
      guard_expected_q <= 1'b0;
    end else begin
      if (start_edge) start_seen_q <= 1'b1;
      else if (rx_parser_byte.valid || !released) start_seen_q <= 1'b0;
      if (state_q != RX_FRAME) frame_edges_q <= 4'd1;
      else if (clk_fall && frame_edges_q != '1) frame_edges_q <= frame_edges_q + 4'd1;
      if (!clk_level) quiet_q <= 7'(LINE_QUIET_US);
      else if (us_tick && quiet_q != '0) quiet_q <= quiet_q - 7'd1;
      if (stop_edge) begin
        guard_left_q     <= 8'(GUARD_MAX_US);
        guard_expected_q <= 1'b1;
      end else begin
        if (guard_expected_q && us_tick) guard_left_q <= guard_left_q - 8'd1;
        if (guard_ending) guard_expected_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------ registered history
  // The previous cycle in RX_WAIT_QUIET: released, with the model's quiet
  // count at or below the re-arm level, and held.
  logic past_run_q;
  logic strobe_prev_q;
  logic released_prev_q;
  logic wait_quiet_prev_q;
  logic rearm_due_prev_q;
  logic hold_prev_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      past_run_q        <= 1'b0;
      strobe_prev_q     <= 1'b0;
      released_prev_q   <= 1'b0;
      wait_quiet_prev_q <= 1'b0;
      rearm_due_prev_q  <= 1'b0;
      hold_prev_q       <= 1'b0;
    end else begin
      past_run_q        <= 1'b1;
      strobe_prev_q     <= rx_parser_byte.valid;
      released_prev_q   <= released;
      wait_quiet_prev_q <= (state_q == RX_WAIT_QUIET);
      rearm_due_prev_q  <= (int'(quiet_q) <= QUIET_REARM);
      hold_prev_q       <= regs_rx_inhibit || tx_rx_inhibit;
    end
  end

  // ------------------------------------------------------------- properties
  always_comb begin
    if (presetn) begin
      // At most one strobe per frame: each ends a frame begun by a start
      // edge since the last strobe, hold or disable; none in two cycles in a
      // row; none while held or off.
      p_strobe_per_start : assert (!rx_parser_byte.valid || start_seen_q);
      p_strobe_not_held_off : assert (!rx_parser_byte.valid || !(state_q inside {RX_HELD, RX_OFF}));
      // Boundary and guard as specified, never together.
      p_guard : assert (rx_regs_guard == (guard_expected_q || stop_edge));
      p_boundary : assert (rx_regs_boundary == ((quiet_q == '0) && (state_q != RX_FRAME)));
      p_guard_not_boundary : assert (!(rx_regs_guard && rx_regs_boundary));
      p_busy : assert (rx_regs_busy == (state_q == RX_FRAME));
      // Internal state against the model (the induction's invariants): a
      // strobe leaves the frame for RX_IDLE or RX_WAIT_QUIET.
      p_strobe_state : assert (!rx_parser_byte.valid || state_q inside {RX_IDLE, RX_WAIT_QUIET});
      p_state_legal :
      assert (state_q inside {RX_OFF, RX_WAIT_QUIET, RX_WAIT_HIGH, RX_IDLE, RX_FRAME, RX_HELD});
      p_quiet_model : assert (quiet_count_q == quiet_q);
      p_guard_model : assert (guard_q == guard_expected_q);
      if (guard_q) begin
        p_guard_count_model : assert (guard_count_q == guard_left_q && guard_left_q != '0);
        p_guard_quiet : assert (int'(quiet_q) >= QUIET_AFTER_POST_STOP);
      end
      if (state_q == RX_FRAME) begin
        p_frame_started : assert (start_seen_q);
        p_frame_edges :
        assert (frame_edges_q != '0 && int'(frame_edges_q) <= EDGES_BEFORE_STOP &&
                int'(edges_left_q) == FRAME_EDGES - int'(frame_edges_q));
      end
    end
  end

  always_comb begin
    if (presetn && past_run_q) begin
      p_strobe_one_cycle : assert (!(rx_parser_byte.valid && strobe_prev_q));
      p_strobe_after_released : assert (!rx_parser_byte.valid || released_prev_q);
      // Re-arm: RX_WAIT_QUIET released goes to RX_IDLE exactly at or below
      // the re-arm level and stays above it; a hold, then a disable, first.
      if (wait_quiet_prev_q) begin
        p_rearm :
        assert (state_q == (!released_prev_q ? (hold_prev_q ? RX_HELD : RX_OFF) :
                            rearm_due_prev_q ? RX_IDLE : RX_WAIT_QUIET));
      end
    end
  end

endmodule

bind ps2_host_frame_rx ps2_host_frame_rx_formal u_frame_rx_formal (
  .pclk                (pclk),
  .presetn             (presetn),
  .frontend_line_status(frontend_line_status),
  .regs_rx_enable      (regs_rx_enable),
  .regs_rx_inhibit     (regs_rx_inhibit),
  .tx_rx_inhibit       (tx_rx_inhibit),
  .rx_parser_byte      (rx_parser_byte),
  .rx_regs_busy        (rx_regs_busy),
  .rx_regs_boundary    (rx_regs_boundary),
  .rx_regs_guard       (rx_regs_guard),
  .state_q             (state_q),
  .guard_q             (guard_q),
  .guard_count_q       (guard_count_q),
  .quiet_count_q       (quiet_count_q),
  .edges_left_q        (edges_left_q)
);
