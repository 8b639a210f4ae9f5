// Cycle model of the frame receiver, written from the specification: the
// state list, the transitions in priority order (the stop edge before the
// timeout, the timeout before any other edge), the timeout, quiet and guard
// timers, the re-arm level, the registered byte strobe and the guard.
class frame_rx_model;
  localparam int unsigned LAST_EDGE = 11;
  localparam int unsigned PARITY_EDGE = 10;
  // RX_WAIT_QUIET arms at or below this quiet count: REARM_QUIET_US ticks of
  // high clock; the boundary still needs the count at 0.
  localparam int unsigned QUIET_REARM = LINE_QUIET_US - REARM_QUIET_US;

  rx_state_e         state_q;
  int unsigned       edge_q;
  bit          [7:0] data_q;
  bit                parity_q;
  int unsigned       timeout_q;
  int unsigned       quiet_q;
  rx_byte_t          byte_q;
  bit                guard_q;
  int unsigned       guard_count_q;

  // Coverage of the guard: stop edges taken, stop edges a hold or a disable
  // took away, and guards ended by the high clock or by the guard counter.
  int unsigned       stop_edges;
  int unsigned       stop_edges_blocked;
  int unsigned       guard_quiet_ends;
  int unsigned       guard_max_ends;

  function new();
    stop_edges         = 0;
    stop_edges_blocked = 0;
    guard_quiet_ends   = 0;
    guard_max_ends     = 0;
    reset();
  endfunction

  // Reset leaves the receiver off and the quiet count loaded: arming after
  // reset needs REARM_QUIET_US ticks of high clock, as after an error.
  function void reset();
    state_q       = RX_OFF;
    edge_q        = 0;
    data_q        = '0;
    parity_q      = 1'b0;
    timeout_q     = 0;
    quiet_q       = LINE_QUIET_US;
    byte_q        = '0;
    guard_q       = 1'b0;
    guard_count_q = 0;
  endfunction

  function bit busy();
    return state_q == RX_FRAME;
  endfunction

  function bit boundary();
    return (quiet_q == 0) && (state_q != RX_FRAME);
  endfunction

  // The fall of edge 11 in RX_FRAME, before any hold or disable.
  function bit last_fall(line_status_t line_status);
    return (state_q == RX_FRAME) && line_status.clk_fall && (edge_q + 1 == LAST_EDGE);
  endfunction

  // A stop edge: the fall of edge 11 taken in RX_FRAME, whatever its outcome
  // and even on the expiring tick; a hold or a disable in the cycle takes it.
  function bit stop_edge(line_status_t line_status, bit enable, bit hold);
    return last_fall(line_status) && enable && !hold;
  endfunction

  // rx_regs_guard in the current cycle: the flop, or the stop edge itself.
  function bit guard(line_status_t line_status, bit enable, bit hold);
    return guard_q || stop_edge(line_status, enable, hold);
  endfunction

  static function bit parity_bad(parity_sense_e sense, bit [7:0] data, bit parity);
    bit ones_odd;
    ones_odd = ^{data, parity};
    case (sense)
      PARITY_ODD:  return !ones_odd;
      PARITY_EVEN: return ones_odd;
      default:     return 1'b0;
    endcase
  endfunction

  static function rx_byte_t emit(bit error, ps2_cause_e cause, bit [7:0] data);
    rx_byte_t result;
    result.valid = 1'b1;
    result.error = error;
    result.cause = cause;
    result.data  = data;
    return result;
  endfunction

  // One clock edge with the inputs sampled at that edge.
  function void step(line_status_t line_status, bit enable, parity_sense_e parity,
                     bit [15:0] timeout_us, bit hold);
    rx_state_e   next_state;
    rx_byte_t    next_byte;
    int unsigned next_timeout;
    bit          next_guard;
    int unsigned next_guard_count;
    // The guard: set and loaded by a stop edge; otherwise, on a tick while set,
    // counted down and cleared once the quiet count shows POST_STOP_US ticks of
    // high clock or the count is at 1 (the GUARD_MAX_US-th tick).
    next_guard       = guard_q;
    next_guard_count = guard_count_q;
    if (stop_edge(line_status, enable, hold)) begin
      next_guard       = 1'b1;
      next_guard_count = GUARD_MAX_US;
      stop_edges++;
    end else if (guard_q && line_status.us_tick) begin
      if (quiet_q <= LINE_QUIET_US - POST_STOP_US) begin
        next_guard = 1'b0;
        guard_quiet_ends++;
      end else if (guard_count_q == 1) begin
        next_guard = 1'b0;
        guard_max_ends++;
      end
      if (guard_count_q != 0) next_guard_count = guard_count_q - 1;
    end
    if (last_fall(line_status) && !stop_edge(line_status, enable, hold)) stop_edges_blocked++;
    next_state   = state_q;
    next_byte    = '0;
    next_timeout = timeout_q;
    if (state_q == RX_FRAME && line_status.us_tick && timeout_q != 0) begin
      next_timeout = timeout_q - 1;
    end
    if (hold) begin
      next_state = RX_HELD;
    end else if (!enable) begin
      next_state = RX_OFF;
    end else begin
      case (state_q)
        RX_OFF:        next_state = RX_WAIT_QUIET;
        RX_HELD:       next_state = RX_WAIT_HIGH;
        RX_WAIT_HIGH:  if (line_status.clk_level) next_state = RX_IDLE;
        RX_WAIT_QUIET: if (quiet_q <= QUIET_REARM) next_state = RX_IDLE;
        RX_IDLE: begin
          if (line_status.clk_fall) begin
            if (!line_status.data_level) begin
              next_state   = RX_FRAME;
              edge_q       = 1;
              next_timeout = timeout_us;
            end else begin
              next_byte  = emit(1'b1, CAUSE_START, 8'h00);
              next_state = RX_WAIT_QUIET;
            end
          end
        end
        RX_FRAME: begin
          // The stop edge completes the frame even on the expiring tick; any
          // other fall in that cycle loses to the timeout, so a stall never
          // outlasts TIMEOUT_US + 1 us.
          if (line_status.clk_fall && edge_q + 1 == LAST_EDGE) begin
            edge_q++;
            if (!line_status.data_level) begin
              next_byte  = emit(1'b1, CAUSE_STOP, data_q);
              next_state = RX_WAIT_QUIET;
            end else if (parity_bad(parity, data_q, parity_q)) begin
              next_byte  = emit(1'b1, CAUSE_PARITY, data_q);
              next_state = RX_IDLE;
            end else begin
              next_byte  = emit(1'b0, CAUSE_PARITY, data_q);
              next_state = RX_IDLE;
            end
          end else if (line_status.us_tick && timeout_q == 0) begin
            next_byte  = emit(1'b1, CAUSE_TIMEOUT, 8'h00);
            next_state = RX_WAIT_QUIET;
          end else if (line_status.clk_fall) begin
            edge_q++;
            if (edge_q < PARITY_EDGE) begin
              data_q[edge_q-2] = line_status.data_level;
            end else begin
              parity_q = line_status.data_level;
            end
          end
        end
        default:       next_state = state_q;
      endcase
    end
    if (!line_status.clk_level) begin
      quiet_q = LINE_QUIET_US;
    end else if (line_status.us_tick && quiet_q != 0) begin
      quiet_q = quiet_q - 1;
    end
    state_q       = next_state;
    byte_q        = next_byte;
    timeout_q     = next_timeout;
    guard_q       = next_guard;
    guard_count_q = next_guard_count;
  endfunction
endclass
