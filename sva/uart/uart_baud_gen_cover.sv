// Cover points of uart_baud_gen for the coverage target: ticks at every
// divisor fraction and at the extreme integer parts, a long run of ticks
// without a restart, and the restarts on enable and on a detector install.
module uart_baud_gen_cover
  import uart_pkg::*;
(
  input logic                  pclk,
  input logic                  presetn,
  input logic [ DIV_INT_W-1:0] div_int,
  input logic [DIV_FRAC_W-1:0] div_frac,
  input logic                  regs_baud_run,
  input logic                  ab_baud_restart,
  input logic                  restart,
  input logic                  tick_q
);

  // 4,096 ticks are 256 bits: long enough for the fraction's carries to
  // repeat 16 times.
  localparam int unsigned LONG_RUN_TICKS = 4096;

  int unsigned ticks_since_restart;
  logic        run_prev;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      ticks_since_restart <= 0;
      run_prev            <= 1'b0;
    end else begin
      run_prev <= regs_baud_run;
      if (restart) begin
        ticks_since_restart <= 0;
      end else if (tick_q && ticks_since_restart < LONG_RUN_TICKS) begin
        ticks_since_restart <= ticks_since_restart + 1;
      end
    end
  end

  c_bg_frac_0 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd0);
  c_bg_frac_1 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd1);
  c_bg_frac_2 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd2);
  c_bg_frac_3 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd3);
  c_bg_frac_4 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd4);
  c_bg_frac_5 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd5);
  c_bg_frac_6 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd6);
  c_bg_frac_7 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd7);
  c_bg_frac_8 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd8);
  c_bg_frac_9 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd9);
  c_bg_frac_10 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd10);
  c_bg_frac_11 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd11);
  c_bg_frac_12 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd12);
  c_bg_frac_13 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd13);
  c_bg_frac_14 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd14);
  c_bg_frac_15 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_frac == 4'd15);
  c_bg_int_1 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_int == 16'd1);
  c_bg_int_2 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_int == 16'd2);
  c_bg_int_65535 :
  cover property (@(posedge pclk) disable iff (!presetn) tick_q && div_int == 16'd65535);
  c_bg_long_run_fraction :
  cover property (@(posedge pclk) disable iff (!presetn)
    tick_q && div_frac != '0 && ticks_since_restart == LONG_RUN_TICKS);
  c_bg_restart_on_enable :
  cover property (@(posedge pclk) disable iff (!presetn) regs_baud_run && !run_prev);
  c_bg_restart_on_install :
  cover property (@(posedge pclk) disable iff (!presetn) regs_baud_run && ab_baud_restart);

endmodule

bind uart_baud_gen uart_baud_gen_cover u_baud_gen_cover (
  .pclk           (pclk),
  .presetn        (presetn),
  .div_int        (div_int),
  .div_frac       (div_frac),
  .regs_baud_run  (regs_baud_run),
  .ab_baud_restart(ab_baud_restart),
  .restart        (restart),
  .tick_q         (tick_q)
);
