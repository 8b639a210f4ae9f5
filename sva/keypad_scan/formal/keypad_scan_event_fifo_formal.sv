// Proof properties of keypad_scan_event_fifo (SymbiYosys, k-induction) against
// a circular-buffer model written from the specification: level, full and
// valid, drop-newest at full with its overflow strobe, flush, and every event
// leaving in order and unchanged.
module keypad_scan_event_fifo_formal
  import keypad_scan_pkg::*;
#(
  parameter  int unsigned FIFO_DEPTH = 16,
  localparam int unsigned LEVEL_W    = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned RAM_DEPTH  = FIFO_DEPTH - 1,
  localparam int unsigned RAM_ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
  localparam int unsigned MODEL_W    = $clog2(FIFO_DEPTH)
) (
  input logic                              pclk,
  input logic                              presetn,
  input kp_event_strobe_t                  debounce_fifo_event,
  input logic                              regs_fifo_pop,
  input logic                              regs_fifo_flush,
  input kp_event_t                         fifo_regs_head,
  input logic                              fifo_regs_valid,
  input logic                              fifo_regs_full,
  input logic             [   LEVEL_W-1:0] fifo_regs_level,
  input logic                              fifo_regs_overflow,
  input logic             [RAM_ADDR_W-1:0] ram_wr_ptr_q,
  input logic             [RAM_ADDR_W-1:0] ram_rd_ptr_q,
  input kp_event_t                         ram_mem            [RAM_DEPTH]
);

  if (FIFO_DEPTH != 2 ** MODEL_W) begin : g_model_depth
    $fatal(1, "keypad_scan_event_fifo_formal: the model needs a power-of-two FIFO_DEPTH");
  end

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------ the specification's model
  // A push goes in unless the FIFO is full without a pop of the same cycle; a
  // pop of an empty FIFO is ignored; a flush empties it, whatever else, and
  // makes no overflow.
  logic                    pop_taken;
  logic                    push_taken;
  logic                    push_dropped;
  kp_event_t               model_mem_q         [FIFO_DEPTH];
  logic      [MODEL_W-1:0] model_rd_q;
  logic      [MODEL_W-1:0] model_wr_index;
  logic      [LEVEL_W-1:0] model_count_q;
  logic                    overflow_expected_q;

  assign pop_taken = regs_fifo_pop && (model_count_q != '0);
  assign push_taken = debounce_fifo_event.valid &&
      ((int'(model_count_q) < FIFO_DEPTH) || pop_taken);
  assign push_dropped = debounce_fifo_event.valid && !push_taken && !regs_fifo_flush;
  assign model_wr_index = MODEL_W'(model_rd_q + MODEL_W'(model_count_q));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_rd_q          <= '0;
      model_count_q       <= '0;
      overflow_expected_q <= 1'b0;
    end else begin
      overflow_expected_q <= push_dropped;
      if (regs_fifo_flush) begin
        model_count_q <= '0;
      end else begin
        model_count_q <= model_count_q + LEVEL_W'(push_taken) - LEVEL_W'(pop_taken);
      end
      if (pop_taken) begin
        model_rd_q <= model_rd_q + MODEL_W'(1);
      end
    end
  end

  always_ff @(posedge pclk) begin
    if (push_taken) begin
      model_mem_q[model_wr_index] <= debounce_fifo_event.word;
    end
  end

  // ------------------------------------------------------------- properties
  // The RAM holds the events behind the head, oldest at the read pointer.
  function automatic logic [RAM_ADDR_W-1:0] ram_index(input int unsigned offset);
    int unsigned index;
    index = int'(ram_rd_ptr_q) + offset;
    if (index >= RAM_DEPTH) index = index - RAM_DEPTH;
    return RAM_ADDR_W'(index);
  endfunction

  int unsigned ram_count;
  int unsigned pointer_distance;

  assign ram_count = (fifo_regs_level == '0) ? 0 : int'(fifo_regs_level) - 1;
  assign pointer_distance = (ram_wr_ptr_q >= ram_rd_ptr_q) ?
      int'(ram_wr_ptr_q) - int'(ram_rd_ptr_q) :
      int'(ram_wr_ptr_q) + RAM_DEPTH - int'(ram_rd_ptr_q);

  always_comb begin
    if (presetn) begin
      // Level, full and valid.
      p_level_is_model : assert (fifo_regs_level == model_count_q);
      p_level_bound : assert (int'(fifo_regs_level) <= FIFO_DEPTH);
      p_full_is_depth : assert (fifo_regs_full == (int'(fifo_regs_level) == FIFO_DEPTH));
      p_valid_is_not_empty : assert (fifo_regs_valid == (fifo_regs_level != '0));
      // Drop-newest: the strobe in c + 1 exactly for a push at full with no
      // pop and no flush in c.
      p_overflow_exact : assert (fifo_regs_overflow == overflow_expected_q);
      // Invariants that close the induction: pointers in range and apart by
      // the events behind the head.
      p_wr_ptr_range : assert (int'(ram_wr_ptr_q) < RAM_DEPTH);
      p_rd_ptr_range : assert (int'(ram_rd_ptr_q) < RAM_DEPTH);
      p_pointers_level : assert (pointer_distance == ((ram_count == RAM_DEPTH) ? 0 : ram_count));
      // The head is the oldest unread event, the RAM holds the rest in order.
      if (fifo_regs_valid) begin
        p_head_is_oldest : assert (fifo_regs_head == model_mem_q[model_rd_q]);
      end
      for (int unsigned entry = 1; entry < FIFO_DEPTH; entry++) begin
        if (entry < int'(fifo_regs_level)) begin
          assert (ram_mem[ram_index(entry-1)] == model_mem_q[MODEL_W'(model_rd_q+MODEL_W'(entry))]);
        end
      end
    end
  end

endmodule

bind keypad_scan_event_fifo keypad_scan_event_fifo_formal #(
  .FIFO_DEPTH(FIFO_DEPTH)
) u_event_fifo_formal (
  .pclk               (pclk),
  .presetn            (presetn),
  .debounce_fifo_event(debounce_fifo_event),
  .regs_fifo_pop      (regs_fifo_pop),
  .regs_fifo_flush    (regs_fifo_flush),
  .fifo_regs_head     (fifo_regs_head),
  .fifo_regs_valid    (fifo_regs_valid),
  .fifo_regs_full     (fifo_regs_full),
  .fifo_regs_level    (fifo_regs_level),
  .fifo_regs_overflow (fifo_regs_overflow),
  .ram_wr_ptr_q       (ram_wr_ptr_q),
  .ram_rd_ptr_q       (ram_rd_ptr_q),
  .ram_mem            (u_ram.mem_q)
);
