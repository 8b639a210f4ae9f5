// Cover points of uart_fifo for the coverage target (every instance, RX and
// TX, every depth of the unit bench): full, overflow, a push and a pop in
// one cycle at full, at one entry and when empty, a pop when empty, a flush
// of a full FIFO and with a push.
module uart_fifo_cover #(
  parameter int unsigned LEVEL_W = 5
) (
  input logic               pclk,
  input logic               presetn,
  input logic               writer_fifo_push,
  input logic               reader_fifo_pop,
  input logic               regs_fifo_flush,
  input logic               pop_accept,
  input logic               valid_q,
  input logic               full_q,
  input logic [LEVEL_W-1:0] level_q,
  input logic               fifo_regs_overflow
);

  c_fifo_full :
  cover property (@(posedge pclk) disable iff (!presetn) full_q);
  c_fifo_overflow :
  cover property (@(posedge pclk) disable iff (!presetn) fifo_regs_overflow);
  c_fifo_push_pop_full :
  cover property (@(posedge pclk) disable iff (!presetn)
    writer_fifo_push && pop_accept && full_q && !regs_fifo_flush);
  c_fifo_push_pop_one :
  cover property (@(posedge pclk) disable iff (!presetn)
    writer_fifo_push && pop_accept && level_q == LEVEL_W'(1) && !regs_fifo_flush);
  c_fifo_push_pop_empty :
  cover property (@(posedge pclk) disable iff (!presetn)
    writer_fifo_push && reader_fifo_pop && !valid_q && !regs_fifo_flush);
  c_fifo_pop_empty :
  cover property (@(posedge pclk) disable iff (!presetn) reader_fifo_pop && !valid_q);
  c_fifo_flush_full :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_flush && full_q);
  c_fifo_flush_push :
  cover property (@(posedge pclk) disable iff (!presetn)
    regs_fifo_flush && writer_fifo_push && valid_q);

endmodule

bind uart_fifo uart_fifo_cover #(
  .LEVEL_W(LEVEL_W)
) u_fifo_cover (
  .pclk              (pclk),
  .presetn           (presetn),
  .writer_fifo_push  (writer_fifo_push),
  .reader_fifo_pop   (reader_fifo_pop),
  .regs_fifo_flush   (regs_fifo_flush),
  .pop_accept        (pop_accept),
  .valid_q           (valid_q),
  .full_q            (full_q),
  .level_q           (level_q),
  .fifo_regs_overflow(fifo_regs_overflow)
);
