// Coverage target: writes the coverage database when the run ends, for a
// bench whose own simulation loop does not (the file named by
// +verilator+coverage+file+). Bound to the units every bench holds; the
// first final block writes, the others find it written.
module uart_cover;

  import "DPI-C" function void uart_cover_write();

  final uart_cover_write();

endmodule

bind uart_baud_gen uart_cover u_cover ();
bind uart_baud_detect uart_cover u_cover ();
bind uart_fifo uart_cover u_cover ();
