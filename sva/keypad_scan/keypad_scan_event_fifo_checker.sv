// Bound checker of keypad_scan_event_fifo: the level follows the strobes of
// the cycle before (push, pop, flush, the drop at full), valid and full
// agree with the level, OVERFLOW comes exactly after a dropped push, the
// head holds without a pop and takes a push into an empty FIFO, and a
// shadow queue of the words gives the head after every pop.
module keypad_scan_event_fifo_checker
  import keypad_scan_pkg::*;
#(
  parameter  int unsigned FIFO_DEPTH = 16,
  localparam int unsigned LEVEL_W    = $clog2(FIFO_DEPTH + 1)
) (
  input logic                           pclk,
  input logic                           presetn,
  input kp_event_strobe_t               debounce_fifo_event,
  input logic                           regs_fifo_pop,
  input logic                           regs_fifo_flush,
  input kp_event_t                      fifo_regs_head,
  input logic                           fifo_regs_valid,
  input logic                           fifo_regs_full,
  input logic             [LEVEL_W-1:0] fifo_regs_level,
  input logic                           fifo_regs_overflow
);

  logic      popped;
  logic      pushed;
  logic      dropped;
  int        level_expected;
  // Shadow of the stored words, oldest first.
  kp_event_t words_q        [$];

  assign popped = regs_fifo_pop && fifo_regs_valid && !regs_fifo_flush;
  assign pushed = debounce_fifo_event.valid && !regs_fifo_flush && (!fifo_regs_full || popped);
  assign dropped = debounce_fifo_event.valid && !regs_fifo_flush && fifo_regs_full && !popped;
  assign level_expected = regs_fifo_flush ? 0 : int'(fifo_regs_level) + int'(pushed) - int'(popped);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      words_q.delete();
    end else if (regs_fifo_flush) begin
      words_q.delete();
    end else begin
      if (popped && words_q.size() != 0) void'(words_q.pop_front());
      if (pushed) words_q.push_back(debounce_fifo_event.word);
    end
  end

  a_level_in_range :
  assert property (@(posedge pclk) disable iff (!presetn) int'(fifo_regs_level) <= FIFO_DEPTH)
  else $error("FIFO level %0d above FIFO_DEPTH", fifo_regs_level);

  a_level_follows_strobes :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> int'(fifo_regs_level) == $past(
    level_expected
  ))
  else $error("FIFO level %0d, the strobes gave %0d", fifo_regs_level, $past(level_expected));

  a_valid_is_not_empty :
  assert property (@(posedge pclk) disable iff (!presetn) fifo_regs_valid == (fifo_regs_level != 0))
  else $error("FIFO valid %0b at level %0d", fifo_regs_valid, fifo_regs_level);

  a_full_is_depth :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_regs_full == (int'(fifo_regs_level) == FIFO_DEPTH))
  else $error("FIFO full %0b at level %0d", fifo_regs_full, fifo_regs_level);

  a_overflow_after_drop :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> fifo_regs_overflow == $past(
    dropped
  ))
  else
    $error(
      "FIFO overflow strobe %0b, a dropped push the cycle before %0b",
      fifo_regs_overflow,
      $past(
        dropped
      )
    );

  a_head_holds :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_regs_valid && !regs_fifo_pop && !regs_fifo_flush |=> fifo_regs_head == $past(
    fifo_regs_head
  ))
  else $error("FIFO head changed without a pop");

  a_head_is_oldest :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_regs_valid && words_q.size() != 0 |-> fifo_regs_head == words_q[0])
  else $error("FIFO head is not the oldest stored event");

  a_status_known :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown(
    {fifo_regs_valid, fifo_regs_full, fifo_regs_level, fifo_regs_overflow}
  ))
  else $error("FIFO status unknown after reset");

  // ----------------------------------------------- counterparts of the proof
  // Properties of the formal proof (the specification's Formal proofs) that
  // the assertions above do not state: the RAM pointers in range and apart
  // by the events behind the head, and the RAM holding those events in order
  // (internal state, read by upward name).
  localparam int unsigned RAM_DEPTH = FIFO_DEPTH - 1;

  int unsigned ram_rd_ptr;
  int unsigned ram_wr_ptr;
  int unsigned ram_count;
  int unsigned pointer_distance;
  logic        ram_in_order;

  assign ram_rd_ptr = int'(keypad_scan_event_fifo.ram_rd_ptr_q);
  assign ram_wr_ptr = int'(keypad_scan_event_fifo.ram_wr_ptr_q);
  assign ram_count = (fifo_regs_level == '0) ? 0 : int'(fifo_regs_level) - 1;
  assign pointer_distance = (ram_wr_ptr >= ram_rd_ptr) ? ram_wr_ptr - ram_rd_ptr :
      ram_wr_ptr + RAM_DEPTH - ram_rd_ptr;

  always_comb begin
    ram_in_order = 1'b1;
    for (int unsigned entry = 1; entry < FIFO_DEPTH; entry++) begin
      if (entry < int'(fifo_regs_level) && entry < words_q.size()) begin
        if (keypad_scan_event_fifo.u_ram.mem_q[(ram_rd_ptr+entry-1)%RAM_DEPTH] != words_q[entry]) begin
          ram_in_order = 1'b0;
        end
      end
    end
  end

  a_ram_pointers :
  assert property (@(posedge pclk) disable iff (!presetn)
    ram_rd_ptr < RAM_DEPTH && ram_wr_ptr < RAM_DEPTH &&
      pointer_distance == ((ram_count == RAM_DEPTH) ? 0 : ram_count))
  else $error("RAM pointers %0d, %0d at level %0d", ram_rd_ptr, ram_wr_ptr, fifo_regs_level);

  a_ram_in_order :
  assert property (@(posedge pclk) disable iff (!presetn) ram_in_order)
  else $error("an event behind the FIFO head is not the stored one");

endmodule

bind keypad_scan_event_fifo keypad_scan_event_fifo_checker #(
  .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (.*);
