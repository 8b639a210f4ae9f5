// Proof properties of uart_fifo (SymbiYosys, k-induction): level, full,
// valid and next level against a circular-buffer model of the
// specification's FIFO rules, RAM pointers consistent with the level, the
// overflow strobe exactly for a push at full with no pop and no flush, and
// every entry leaving in order and unchanged.
module uart_fifo_formal #(
  parameter  int unsigned WIDTH      = 8,
  parameter  int unsigned DEPTH      = 16,
  localparam int unsigned LEVEL_W    = $clog2(DEPTH + 1),
  localparam int unsigned RAM_DEPTH  = DEPTH - 1,
  localparam int unsigned RAM_ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
  localparam int unsigned MODEL_W    = $clog2(DEPTH)
) (
  input logic                  pclk,
  input logic                  presetn,
  input logic                  writer_fifo_push,
  input logic [     WIDTH-1:0] writer_fifo_data,
  input logic                  reader_fifo_pop,
  input logic                  regs_fifo_flush,
  input logic [     WIDTH-1:0] fifo_reader_head,
  input logic                  fifo_reader_valid,
  input logic                  fifo_regs_full,
  input logic [   LEVEL_W-1:0] fifo_regs_level,
  input logic [   LEVEL_W-1:0] fifo_regs_level_next,
  input logic                  fifo_regs_overflow,
  input logic [RAM_ADDR_W-1:0] ram_wr_ptr_q,
  input logic [RAM_ADDR_W-1:0] ram_rd_ptr_q,
  input logic [     WIDTH-1:0] ram_mem             [RAM_DEPTH]
);

  if (DEPTH != 2 ** MODEL_W) begin : g_model_depth
    $fatal(1, "uart_fifo_formal: the model needs a power-of-two DEPTH");
  end

  // The proof starts in reset; afterwards reset may come at any cycle.
  logic formal_started_q = 1'b0;
  always_ff @(posedge pclk) formal_started_q <= 1'b1;
  always_comb if (!formal_started_q) assume (!presetn);

  // ------------------------------------------------ the specification's model
  // A pop of an empty FIFO is ignored; a push goes in unless the FIFO is full
  // without a pop of the same cycle; a flush empties it, whatever else.
  logic               pop_taken;
  logic               push_taken;
  logic               push_dropped;
  logic [  WIDTH-1:0] model_mem_q    [DEPTH];
  logic [MODEL_W-1:0] model_rd_q;
  logic [MODEL_W-1:0] model_wr_index;
  logic [LEVEL_W-1:0] model_count_q;
  logic [LEVEL_W-1:0] model_count_d;

  assign pop_taken = reader_fifo_pop && (model_count_q != '0);
  assign push_taken = writer_fifo_push && ((int'(model_count_q) < DEPTH) || pop_taken);
  assign push_dropped = writer_fifo_push && !push_taken && !regs_fifo_flush;
  assign model_wr_index = MODEL_W'(model_rd_q + MODEL_W'(model_count_q));
  assign model_count_d = regs_fifo_flush ? '0 :
      model_count_q + LEVEL_W'(push_taken) - LEVEL_W'(pop_taken);

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_rd_q    <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_d;
      if (regs_fifo_flush) begin
        model_rd_q <= '0;
      end else if (pop_taken) begin
        model_rd_q <= model_rd_q + MODEL_W'(1);
      end
    end
  end

  always_ff @(posedge pclk) begin
    if (push_taken) begin
      model_mem_q[model_wr_index] <= writer_fifo_data;
    end
  end

  // ------------------------------------------------------------- properties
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
      // Level, full, valid and the next-cycle level.
      p_level_bound : assert (int'(fifo_regs_level) <= DEPTH);
      p_level_is_model : assert (fifo_regs_level == model_count_q);
      p_level_next_is_model : assert (fifo_regs_level_next == model_count_d);
      p_full_is_level_depth : assert (fifo_regs_full == (int'(fifo_regs_level) == DEPTH));
      p_valid_is_not_empty : assert (fifo_reader_valid == (fifo_regs_level != '0));
      // Drop-newest: the overflow strobe exactly for a push that does not go in.
      p_overflow_exact : assert (fifo_regs_overflow == push_dropped);
      // Pointers in range and apart by the entries behind the head (equal
      // when the RAM is empty or full).
      p_wr_ptr_range : assert (int'(ram_wr_ptr_q) < RAM_DEPTH);
      p_rd_ptr_range : assert (int'(ram_rd_ptr_q) < RAM_DEPTH);
      p_pointers_level : assert (pointer_distance == ((ram_count == RAM_DEPTH) ? 0 : ram_count));
      // The head is the oldest entry and the RAM holds the rest in order.
      if (fifo_reader_valid) begin
        p_head_is_oldest : assert (fifo_reader_head == model_mem_q[model_rd_q]);
      end
      for (int unsigned entry = 1; entry < DEPTH; entry++) begin
        if (entry < int'(fifo_regs_level)) begin
          assert (ram_mem[ram_index(entry-1)] == model_mem_q[MODEL_W'(model_rd_q+MODEL_W'(entry))]);
        end
      end
    end
  end

endmodule

bind uart_fifo uart_fifo_formal #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_formal (
  .pclk                (pclk),
  .presetn             (presetn),
  .writer_fifo_push    (writer_fifo_push),
  .writer_fifo_data    (writer_fifo_data),
  .reader_fifo_pop     (reader_fifo_pop),
  .regs_fifo_flush     (regs_fifo_flush),
  .fifo_reader_head    (fifo_reader_head),
  .fifo_reader_valid   (fifo_reader_valid),
  .fifo_regs_full      (fifo_regs_full),
  .fifo_regs_level     (fifo_regs_level),
  .fifo_regs_level_next(fifo_regs_level_next),
  .fifo_regs_overflow  (fifo_regs_overflow),
  .ram_wr_ptr_q        (ram_wr_ptr_q),
  .ram_rd_ptr_q        (ram_rd_ptr_q),
  .ram_mem             (u_ram.mem_q)
);
