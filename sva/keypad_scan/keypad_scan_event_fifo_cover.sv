// Cover points of keypad_scan_event_fifo for the coverage target: full,
// overflow, a push and a pop in one cycle at full and at one entry, a push
// with a pop of the empty FIFO, a pop of the empty FIFO, a flush of a filled
// FIFO and with a push or a pop, and the RAM pointers wrapping.
module keypad_scan_event_fifo_cover #(
  parameter int unsigned FIFO_DEPTH = 16,
  parameter int unsigned RAM_ADDR_W = 4
) (
  input logic                  pclk,
  input logic                  presetn,
  input logic                  push_event,
  input logic                  regs_fifo_pop,
  input logic                  regs_fifo_flush,
  input logic                  push_accept,
  input logic                  pop_accept,
  input logic                  valid_q,
  input logic                  full_q,
  input logic                  overflow_q,
  input logic                  ram_empty,
  input logic                  ram_wr_en,
  input logic [RAM_ADDR_W-1:0] ram_wr_ptr_q
);

  localparam logic [RAM_ADDR_W-1:0] RAM_LAST_ADDR = RAM_ADDR_W'(FIFO_DEPTH - 2);

  logic push_pop;

  assign push_pop = push_accept && pop_accept;

  c_fifo_full :
  cover property (@(posedge pclk) disable iff (!presetn) full_q);
  c_fifo_overflow :
  cover property (@(posedge pclk) disable iff (!presetn) overflow_q);
  c_fifo_push_pop_full :
  cover property (@(posedge pclk) disable iff (!presetn) push_pop && full_q);
  c_fifo_push_pop_one :
  cover property (@(posedge pclk) disable iff (!presetn) push_pop && valid_q && ram_empty);
  c_fifo_push_pop_empty :
  cover property (@(posedge pclk) disable iff (!presetn) push_event && regs_fifo_pop && !valid_q);
  c_fifo_pop_empty :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_pop && !valid_q);
  c_fifo_flush :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_flush && valid_q);
  c_fifo_flush_push :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_flush && push_event);
  c_fifo_flush_pop :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_flush && pop_accept);
  c_fifo_ram_wrap :
  cover property (@(posedge pclk) disable iff (!presetn) ram_wr_en && ram_wr_ptr_q == RAM_LAST_ADDR);

endmodule

bind keypad_scan_event_fifo keypad_scan_event_fifo_cover #(
  .FIFO_DEPTH(FIFO_DEPTH),
  .RAM_ADDR_W(RAM_ADDR_W)
) u_event_fifo_cover (
  .pclk           (pclk),
  .presetn        (presetn),
  .push_event     (debounce_fifo_event.valid),
  .regs_fifo_pop  (regs_fifo_pop),
  .regs_fifo_flush(regs_fifo_flush),
  .push_accept    (push_accept),
  .pop_accept     (pop_accept),
  .valid_q        (valid_q),
  .full_q         (full_q),
  .overflow_q     (overflow_q),
  .ram_empty      (ram_empty),
  .ram_wr_en      (ram_wr_en),
  .ram_wr_ptr_q   (ram_wr_ptr_q)
);
