// Bound assertions for uart_fifo: level bounds and consistency of level,
// full and valid; level steps by the strobes; flush empties; the overflow
// strobe exactly for a push at full without a pop; head held without a pop;
// and the counterparts of its formal proof: RAM pointers in range and
// consistent with the level, every entry leaving in order and unchanged.
module uart_fifo_checker #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 16,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input logic               pclk,
  input logic               presetn,
  input logic               writer_fifo_push,
  input logic               reader_fifo_pop,
  input logic               regs_fifo_flush,
  input logic [  WIDTH-1:0] writer_fifo_data,
  input logic [  WIDTH-1:0] fifo_reader_head,
  input logic               fifo_reader_valid,
  input logic               fifo_regs_full,
  input logic [LEVEL_W-1:0] fifo_regs_level,
  input logic [LEVEL_W-1:0] fifo_regs_level_next,
  input logic               fifo_regs_overflow
);

  logic pop_done;
  logic push_done;
  int   level_next;

  assign pop_done = reader_fifo_pop && fifo_reader_valid;
  assign push_done = writer_fifo_push && (!fifo_regs_full || pop_done);
  assign level_next = regs_fifo_flush ? 0 : int'(fifo_regs_level) + int'(push_done) - int'(pop_done);

  a_level_bound :
  assert property (@(posedge pclk) disable iff (!presetn) int'(fifo_regs_level) <= DEPTH)
  else $error("FIFO level %0d above DEPTH %0d", fifo_regs_level, DEPTH);

  a_full_is_level_depth :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_regs_full == (int'(fifo_regs_level) == DEPTH))
  else $error("FIFO full %b with level %0d", fifo_regs_full, fifo_regs_level);

  a_valid_is_level_nonzero :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_reader_valid == (fifo_regs_level != 0))
  else $error("FIFO valid %b with level %0d", fifo_reader_valid, fifo_regs_level);

  a_level_next_output :
  assert property (@(posedge pclk) disable iff (!presetn) int'(fifo_regs_level_next) == level_next)
  else $error("FIFO next level %0d, expected %0d", fifo_regs_level_next, level_next);

  a_level_follows :
  assert property (@(posedge pclk) disable iff (!presetn) 1'b1 |=> int'(fifo_regs_level) == $past(
    level_next
  ))
  else $error("FIFO level %0d, expected %0d from the strobes", fifo_regs_level, $past(level_next));

  a_overflow_exact :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_regs_overflow == (writer_fifo_push && fifo_regs_full && !pop_done && !regs_fifo_flush))
  else
    $error("FIFO overflow strobe %b not a push at full without a pop or flush", fifo_regs_overflow);

  a_head_holds :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_reader_valid && !reader_fifo_pop && !regs_fifo_flush |=> fifo_reader_head == $past(
    fifo_reader_head
  ))
  else $error("FIFO head changed without a pop or flush");

  // ----------------------------------------------- counterparts of the proof
  // The RAM pointers against the level (internal state, read by upward
  // name), and every entry against a queue model.
  localparam int unsigned RAM_DEPTH = DEPTH - 1;

  logic [WIDTH-1:0] model_q          [$];
  logic [WIDTH-1:0] model_head;
  int               ram_count;
  int               pointer_distance;
  logic             ram_in_order;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      model_q.delete();
    end else if (regs_fifo_flush) begin
      model_q.delete();
    end else begin
      if (pop_done) void'(model_q.pop_front());
      if (push_done) model_q.push_back(writer_fifo_data);
    end
  end

  always_comb begin
    model_head       = (model_q.size() != 0) ? model_q[0] : '0;
    ram_count        = (fifo_regs_level == 0) ? 0 : int'(fifo_regs_level) - 1;
    pointer_distance = int'(uart_fifo.ram_wr_ptr_q) - int'(uart_fifo.ram_rd_ptr_q);
    if (pointer_distance < 0) pointer_distance += RAM_DEPTH;
    ram_in_order = 1'b1;
    for (int entry = 1; entry < model_q.size(); entry++) begin
      if (uart_fifo.u_ram.mem_q[(int'(uart_fifo.ram_rd_ptr_q) + entry - 1) % RAM_DEPTH] !=
          model_q[entry]) begin
        ram_in_order = 1'b0;
      end
    end
  end

  a_pointers_in_range :
  assert property (@(posedge pclk) disable iff (!presetn)
    int'(uart_fifo.ram_wr_ptr_q) < RAM_DEPTH && int'(uart_fifo.ram_rd_ptr_q) < RAM_DEPTH)
  else $error("FIFO RAM pointer out of range");

  a_pointers_level :
  assert property (@(posedge pclk) disable iff (!presetn)
    pointer_distance == ((ram_count == RAM_DEPTH) ? 0 : ram_count))
  else $error("FIFO RAM pointers %0d apart with level %0d", pointer_distance, fifo_regs_level);

  a_model_level :
  assert property (@(posedge pclk) disable iff (!presetn) model_q.size() == int'(fifo_regs_level))
  else $error("FIFO level %0d, the queue model holds %0d", fifo_regs_level, model_q.size());

  a_head_is_oldest :
  assert property (@(posedge pclk) disable iff (!presetn)
    fifo_reader_valid |-> fifo_reader_head == model_head)
  else $error("FIFO head %h, oldest entry %h", fifo_reader_head, model_head);

  a_ram_unread_kept :
  assert property (@(posedge pclk) disable iff (!presetn) ram_in_order)
  else $error("FIFO RAM entry behind the head overwritten or out of order");

endmodule

bind uart_fifo uart_fifo_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_checker (.*);
