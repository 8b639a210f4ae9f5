// ps2_host_frame_rx: PS/2 device-to-host frame receiver. Samples the filtered
// data on each filtered clock fall, checks start, parity and stop, times the
// frame out, drops a frame cut by the block's own clock hold, and reports the
// frame boundary and the post-stop guard to the commit controller.
module ps2_host_frame_rx
  import ps2_host_pkg::*;
(
  input  logic                 pclk,
  input  logic                 presetn,
  input  line_status_t         frontend_line_status,
  input  logic                 regs_rx_enable,
  input  parity_sense_e        regs_rx_parity,
  input  logic          [15:0] regs_rx_timeout_us,
  input  logic                 regs_rx_inhibit,
  input  logic                 tx_rx_inhibit,
  output rx_byte_t             rx_parser_byte,
  output logic                 rx_regs_busy,
  output logic                 rx_regs_boundary,
  output logic                 rx_regs_guard
);

  localparam int unsigned EDGE_W = 4;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned QUIET_W = 7;
  localparam int unsigned DATA_W = 8;
  localparam int unsigned GUARD_W = 8;
  // Edges left after the start edge: d0 .. d7, parity, stop.
  localparam logic [EDGE_W-1:0] EDGES_AFTER_START = EDGE_W'(10);
  localparam logic [EDGE_W-1:0] EDGES_LEFT_PARITY = EDGE_W'(2);
  localparam logic [EDGE_W-1:0] EDGES_LEFT_STOP = EDGE_W'(1'b1);
  localparam logic [QUIET_W-1:0] QUIET_LOAD = QUIET_W'(LINE_QUIET_US);
  // The quiet count at or below this: the clock has been high REARM_QUIET_US,
  // longer than the protocol's 50 us longest in-frame high phase and shorter
  // than the 55 us after a stop rise at which a legal device's next start
  // edge can fall.
  localparam logic [QUIET_W-1:0] QUIET_REARM = QUIET_W'(LINE_QUIET_US - REARM_QUIET_US);
  // The quiet count at or below this: the clock has been high POST_STOP_US.
  localparam logic [QUIET_W-1:0] QUIET_POST_STOP = QUIET_W'(LINE_QUIET_US - POST_STOP_US);
  localparam logic [GUARD_W-1:0] GUARD_LOAD = GUARD_W'(GUARD_MAX_US);
  localparam logic [GUARD_W-1:0] GUARD_LAST = GUARD_W'(1'b1);
  localparam logic START_BIT = 1'b0;
  localparam logic STOP_BIT = 1'b1;

  if (LINE_QUIET_US < 1 || LINE_QUIET_US >= 2 ** QUIET_W) begin : g_bad_quiet
    $fatal(1, "ps2_host_frame_rx: LINE_QUIET_US %0d does not fit the quiet counter", LINE_QUIET_US);
  end
  if (REARM_QUIET_US < 1 || REARM_QUIET_US >= LINE_QUIET_US) begin : g_bad_rearm
    $fatal(1, "ps2_host_frame_rx: REARM_QUIET_US %0d not below LINE_QUIET_US", REARM_QUIET_US);
  end
  if (POST_STOP_US < 1 || POST_STOP_US >= LINE_QUIET_US) begin : g_bad_post_stop
    $fatal(1, "ps2_host_frame_rx: POST_STOP_US %0d not below LINE_QUIET_US", POST_STOP_US);
  end
  if (GUARD_MAX_US < 2 || GUARD_MAX_US >= 2 ** GUARD_W) begin : g_bad_guard
    $fatal(1, "ps2_host_frame_rx: GUARD_MAX_US %0d does not fit the guard counter", GUARD_MAX_US);
  end

  logic us_tick;
  logic clk_level;
  logic data_level;
  logic clk_fall;

  assign us_tick    = frontend_line_status.us_tick;
  assign clk_level  = frontend_line_status.clk_level;
  assign data_level = frontend_line_status.data_level;
  assign clk_fall   = frontend_line_status.clk_fall;

  rx_state_e               state_q;
  rx_state_e               state_d;

  // ------------------------------------------------------------ quiet timer
  // Reloaded while the clock is low, counts ticks while it is high and rests
  // at 0: re-armed from 51 to 52 us after the rising edge, quiet (the frame
  // boundary) from 69 to 70 us.
  logic      [QUIET_W-1:0] quiet_count_q;
  logic                    line_quiet;
  logic                    line_rearm;
  logic                    quiet_count_dec;

  assign line_quiet      = (quiet_count_q == '0);
  assign line_rearm      = (quiet_count_q <= QUIET_REARM);
  assign quiet_count_dec = us_tick && !line_quiet;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      quiet_count_q <= QUIET_LOAD;
    end else if (!clk_level) begin
      quiet_count_q <= QUIET_LOAD;
    end else if (quiet_count_dec) begin
      quiet_count_q <= quiet_count_q - QUIET_W'(1'b1);
    end
  end

  // -------------------------------------------------------- frame tracking
  logic                 rx_hold;
  logic                 frame_start;
  logic                 frame_edge;
  logic                 stop_edge;
  logic                 data_edge;
  logic                 timeout_expired;
  logic                 timeout_dec;
  logic [   EDGE_W-1:0] edges_left_q;
  logic [   DATA_W-1:0] data_shift_q;
  logic                 parity_q;
  logic                 parity_ok;
  logic [TIMEOUT_W-1:0] timeout_count_q;

  assign rx_hold    = regs_rx_inhibit || tx_rx_inhibit;
  assign frame_edge = (state_q == RX_FRAME) && clk_fall;
  assign stop_edge  = (edges_left_q == EDGES_LEFT_STOP);
  assign data_edge  = frame_edge && (edges_left_q > EDGES_LEFT_PARITY);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      edges_left_q <= '0;
    end else if (frame_start) begin
      edges_left_q <= EDGES_AFTER_START;
    end else if (frame_edge) begin
      edges_left_q <= edges_left_q - EDGE_W'(1'b1);
    end
  end

  // LSB first: after the eighth data edge d0 sits in bit 0.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      data_shift_q <= '0;
    end else if (data_edge) begin
      data_shift_q <= {data_level, data_shift_q[DATA_W-1:1]};
    end
  end

  // Running parity over d0 .. d7 and the parity bit: 1 means an odd count of
  // ones, so the stop edge needs no wide XOR.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      parity_q <= 1'b0;
    end else if (frame_start) begin
      parity_q <= 1'b0;
    end else if (frame_edge && !stop_edge) begin
      parity_q <= parity_q ^ data_level;
    end
  end

  // The register file never stores the reserved code; it reads as odd.
  always_comb begin
    case (regs_rx_parity)
      PARITY_EVEN:             parity_ok = !parity_q;
      PARITY_IGNORE:           parity_ok = 1'b1;
      PARITY_ODD, PARITY_RSVD: parity_ok = parity_q;
    endcase
  end

  // ---------------------------------------------------------- timeout timer
  // Loaded at the start edge; a tick that finds it at 0 expires the frame.
  assign timeout_expired = (state_q == RX_FRAME) && us_tick && (timeout_count_q == '0);
  assign timeout_dec     = (state_q == RX_FRAME) && us_tick && (timeout_count_q != '0);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      timeout_count_q <= '0;
    end else if (frame_start) begin
      timeout_count_q <= regs_rx_timeout_us;
    end else if (timeout_dec) begin
      timeout_count_q <= timeout_count_q - TIMEOUT_W'(1'b1);
    end
  end

  // ---------------------------------------------------------- state machine
  rx_byte_t rx_byte_d;
  rx_byte_t rx_byte_q;

  logic     stop_taken;

  always_comb begin
    state_d         = state_q;
    frame_start     = 1'b0;
    stop_taken      = 1'b0;
    rx_byte_d       = '0;
    rx_byte_d.cause = CAUSE_PARITY;
    if (rx_hold) begin
      // The device sees the low clock and resends the whole byte.
      state_d = RX_HELD;
    end else if (!regs_rx_enable) begin
      state_d = RX_OFF;
    end else begin
      case (state_q)
        RX_OFF: begin
          state_d = RX_WAIT_QUIET;
        end
        RX_HELD: begin
          // The device has aborted its byte, so a high clock is enough.
          state_d = RX_WAIT_HIGH;
        end
        RX_WAIT_HIGH: begin
          if (clk_level) begin
            state_d = RX_IDLE;
          end
        end
        RX_WAIT_QUIET: begin
          if (line_rearm) begin
            state_d = RX_IDLE;
          end
        end
        RX_IDLE: begin
          if (clk_fall) begin
            if (data_level == START_BIT) begin
              state_d     = RX_FRAME;
              frame_start = 1'b1;
            end else begin
              state_d         = RX_WAIT_QUIET;
              rx_byte_d.valid = 1'b1;
              rx_byte_d.error = 1'b1;
              rx_byte_d.cause = CAUSE_START;
            end
          end
        end
        RX_FRAME: begin
          // A stop edge completes the frame even on the expiring tick; any
          // other edge loses to the timeout, so a stall is never stretched.
          if (clk_fall && stop_edge) begin
            stop_taken      = 1'b1;
            rx_byte_d.valid = 1'b1;
            rx_byte_d.data  = data_shift_q;
            if (data_level != STOP_BIT) begin
              // Alignment is lost: re-arm only after a high clock longer
              // than any in-frame high phase.
              state_d         = RX_WAIT_QUIET;
              rx_byte_d.error = 1'b1;
              rx_byte_d.cause = CAUSE_STOP;
            end else if (!parity_ok) begin
              // Alignment is kept, so the next fall is a start bit.
              state_d         = RX_IDLE;
              rx_byte_d.error = 1'b1;
              rx_byte_d.cause = CAUSE_PARITY;
            end else begin
              state_d = RX_IDLE;
            end
          end else if (timeout_expired) begin
            state_d         = RX_WAIT_QUIET;
            rx_byte_d.valid = 1'b1;
            rx_byte_d.error = 1'b1;
            rx_byte_d.cause = CAUSE_TIMEOUT;
          end
        end
        default: begin
          state_d = RX_OFF;
        end
      endcase
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q <= RX_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // The strobe is written every cycle; the payload only with a strobe.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      rx_byte_q.valid <= 1'b0;
      rx_byte_q.error <= 1'b0;
      rx_byte_q.cause <= CAUSE_PARITY;
      rx_byte_q.data  <= '0;
    end else begin
      rx_byte_q.valid <= rx_byte_d.valid;
      if (rx_byte_d.valid) begin
        rx_byte_q.error <= rx_byte_d.error;
        rx_byte_q.cause <= rx_byte_d.cause;
        rx_byte_q.data  <= rx_byte_d.data;
      end
    end
  end

  // ------------------------------------------------------- post-stop guard
  // From a taken stop edge until the clock has been high POST_STOP_US (the
  // device has retested it and will not resend the byte just taken), or
  // GUARD_MAX_US ticks if the clock stays low; a forced hold waits for it.
  logic               guard_q;
  logic [GUARD_W-1:0] guard_count_q;
  logic               guard_tick;
  logic               guard_end;

  assign guard_tick = us_tick && guard_q;
  assign guard_end  = guard_tick && ((quiet_count_q <= QUIET_POST_STOP) ||
      (guard_count_q == GUARD_LAST));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      guard_q <= 1'b0;
    end else if (stop_taken) begin
      guard_q <= 1'b1;
    end else if (guard_end) begin
      guard_q <= 1'b0;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      guard_count_q <= '0;
    end else if (stop_taken) begin
      guard_count_q <= GUARD_LOAD;
    end else if (guard_tick) begin
      guard_count_q <= guard_count_q - GUARD_W'(1'b1);
    end
  end

  assign rx_parser_byte   = rx_byte_q;
  assign rx_regs_busy     = (state_q == RX_FRAME);
  assign rx_regs_boundary = line_quiet && (state_q != RX_FRAME);
  // The stop edge's own cycle counts, so no forced hold slips in before guard_q.
  assign rx_regs_guard    = guard_q || stop_taken;

endmodule
