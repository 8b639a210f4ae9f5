// Reference model of the receive path for the top-level testbench: frame
// outcome (stop, then parity), the set 2 prefix and suppression rules, and
// the event FIFO (drop newest when full), written from the specification.
`ifndef PS2_REF_MODEL_SVH
`define PS2_REF_MODEL_SVH

class ps2_ref_model;

  // Scan codes with a fixed meaning in scan code set 2.
  localparam bit [7:0] CODE_EXTENDED = 8'hE0;
  localparam bit [7:0] CODE_BREAK = 8'hF0;
  localparam bit [7:0] CODE_PAUSE = 8'hE1;

  int unsigned       fifo_depth;

  // ACTIVE configuration installed by the last commit's swap.
  bit                cfg_enable;
  bit          [1:0] cfg_parity;
  bit                cfg_suppress;
  bit                cfg_raw;

  // Prefix flags and the typematic record (last make, valid bit separate).
  bit                extended_pending;
  bit                break_pending;
  bit                last_make_valid;
  bit                last_make_extended;
  bit          [7:0] last_make_code;

  // The modelled FIFO, oldest event first.
  ps2_event_t        expected_queue     [$];

  bit                overflow_seen;
  int unsigned       drops;
  int unsigned       error_events;
  int unsigned       events_pushed;

  function new(int unsigned fifo_depth);
    this.fifo_depth = fifo_depth;
    reset();
  endfunction

  function void reset();
    cfg_enable   = 1'b0;
    cfg_parity   = PARITY_ODD;
    cfg_suppress = 1'b0;
    cfg_raw      = 1'b0;
    forget_prefixes();
    forget_last_make();
    expected_queue.delete();
    overflow_seen = 1'b0;
    drops         = 0;
    error_events  = 0;
    events_pushed = 0;
  endfunction

  // The register file clamps a PARITY write of 3 to 0, so 3 never reaches
  // ACTIVE; it is read as odd here for the same reason.
  function void set_config(bit enable, bit [1:0] parity, bit suppress, bit raw);
    cfg_enable   = enable;
    cfg_parity   = (parity == PARITY_RSVD) ? PARITY_ODD : parity;
    cfg_suppress = suppress;
    cfg_raw      = raw;
    // Flags are held clear while disabled or raw; the record also while
    // suppression is off. Otherwise the parser state survives the commit.
    if (!cfg_enable || cfg_raw) begin
      forget_prefixes();
    end
    if (!cfg_enable || cfg_raw || !cfg_suppress) begin
      forget_last_make();
    end
  endfunction

  function void frame_received(bit [7:0] data, bit parity_bit, bit stop_bit);
    int unsigned ones;
    bit          parity_good;
    if (!cfg_enable) begin
      return;
    end
    // Stop is checked first: a frame with both faults is a STOP error.
    if (stop_bit == 1'b0) begin
      push_error(CAUSE_STOP, data);
      return;
    end
    ones = 0;
    for (int i = 0; i < 8; i++) begin
      ones += data[i];
    end
    ones += parity_bit;
    case (cfg_parity)
      PARITY_ODD:  parity_good = (ones % 2) == 1;
      PARITY_EVEN: parity_good = (ones % 2) == 0;
      default:     parity_good = 1'b1;
    endcase
    if (!parity_good) begin
      push_error(CAUSE_PARITY, data);
      return;
    end
    good_byte(data);
  endfunction

  function void start_error();
    if (cfg_enable) begin
      push_error(CAUSE_START, 8'h00);
    end
  endfunction

  function void timeout_error();
    if (cfg_enable) begin
      push_error(CAUSE_TIMEOUT, 8'h00);
    end
  endfunction

  function void flush();
    expected_queue.delete();
  endfunction

  function bit pop_expected(output ps2_event_t event_word);
    if (expected_queue.size() == 0) begin
      event_word = '0;
      return 1'b0;
    end
    event_word = expected_queue.pop_front();
    return 1'b1;
  endfunction

  // Look at the expected event `depth` places behind the head (0 = head)
  // without consuming it; 0 when there is none.
  function bit peek_expected(int unsigned depth, output ps2_event_t event_word);
    if (depth >= expected_queue.size()) begin
      event_word = '0;
      return 1'b0;
    end
    event_word = expected_queue[depth];
    return 1'b1;
  endfunction

  function int unsigned pending();
    return expected_queue.size();
  endfunction

  // ---------------------------------------------------------------- internals

  function void forget_prefixes();
    extended_pending = 1'b0;
    break_pending    = 1'b0;
  endfunction

  function void forget_last_make();
    last_make_valid    = 1'b0;
    last_make_extended = 1'b0;
    last_make_code     = 8'h00;
  endfunction

  // Device responses (acknowledge, resend, echo, self-test results, buffer
  // overrun) that suppression must never swallow.
  function bit is_response_byte(bit [7:0] code);
    case (code)
      8'h00, 8'hAA, 8'hEE, 8'hFA, 8'hFC, 8'hFD, 8'hFE, 8'hFF: return 1'b1;
      default:                                                return 1'b0;
    endcase
  endfunction

  // Codes suppression never drops and that leave the typematic record: the
  // responses, and E1, since Pause has no repeat and no break.
  function bit is_never_suppressed(bit [7:0] code);
    return is_response_byte(code) || (code == CODE_PAUSE);
  endfunction

  function void good_byte(bit [7:0] data);
    bit is_break;
    bit is_extended;
    if (cfg_raw) begin
      push_event(make_word(1'b0, CAUSE_PARITY, 1'b0, 1'b0, data));
      return;
    end
    if (data == CODE_EXTENDED) begin
      extended_pending = 1'b1;
      return;
    end
    if (data == CODE_BREAK) begin
      break_pending = 1'b1;
      return;
    end
    // A code byte: it consumes both flags whether or not it is emitted.
    is_break    = break_pending;
    is_extended = extended_pending;
    forget_prefixes();
    if (cfg_suppress && !is_never_suppressed(data)) begin
      if (is_break) begin
        if (last_make_valid && last_make_extended == is_extended && last_make_code == data) begin
          forget_last_make();
        end
      end else begin
        if (last_make_valid && last_make_extended == is_extended && last_make_code == data) begin
          // Typematic repeat of the key already reported: dropped.
          return;
        end
        last_make_valid    = 1'b1;
        last_make_extended = is_extended;
        last_make_code     = data;
      end
    end
    push_event(make_word(1'b0, CAUSE_PARITY, is_break, is_extended, data));
  endfunction

  function void push_error(ps2_cause_e cause, bit [7:0] data);
    forget_prefixes();
    forget_last_make();
    error_events++;
    push_event(make_word(1'b1, cause, 1'b0, 1'b0, data));
  endfunction

  function ps2_event_t make_word(bit is_error, ps2_cause_e cause, bit is_break, bit is_extended,
                                 bit [7:0] code);
    ps2_event_t event_word;
    event_word.error    = is_error;
    event_word.cause    = is_error ? cause : CAUSE_PARITY;
    event_word.brk      = is_break;
    event_word.extended = is_extended;
    event_word.code     = code;
    return event_word;
  endfunction

  function void push_event(ps2_event_t event_word);
    if (expected_queue.size() >= fifo_depth) begin
      // Full: the newest event is the one lost.
      drops++;
      overflow_seen = 1'b1;
      return;
    end
    expected_queue.push_back(event_word);
    events_pushed++;
  endfunction

endclass

`endif
