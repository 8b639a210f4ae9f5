// Constants of the top-level testbench: the parameters of the block under
// test, the clock period and drive point, and the STATUS field positions.
`ifndef PS2_TB_PARAMS_SVH
`define PS2_TB_PARAMS_SVH

package ps2_tb_params_pkg;
  timeunit 1ps; timeprecision 1ps;

  // Parameters of the block under test (the top level's defaults).
  localparam int unsigned TB_CLK_MHZ = 400;
  localparam int unsigned TB_FIFO_DEPTH = 16;
  localparam int unsigned TB_GLITCH_MAX = 255;
  localparam int unsigned TB_TIMEOUT_US = 1000;
  localparam int unsigned TB_INHIBIT_US = 200;
  localparam int unsigned TB_SYNC_STAGES = 2;

  // pclk period and the offset of the testbench's drive point after each
  // rising edge, in picoseconds (the package's time unit).
  localparam longint unsigned TB_CYCLE_PS = 2500;
  localparam longint unsigned TB_DRIVE_OFFSET_PS = 625;

  // STATUS fields.
  localparam int unsigned ST_EMPTY = 0;
  localparam int unsigned ST_FULL = 1;
  localparam int unsigned ST_RX_BUSY = 2;
  localparam int unsigned ST_COMMIT_BUSY = 3;
  localparam int unsigned ST_TX_BUSY = 4;
  localparam int unsigned ST_INHIBIT = 5;
  localparam int unsigned ST_CLK_LEVEL = 6;
  localparam int unsigned ST_DATA_LEVEL = 7;
  localparam int unsigned ST_LEVEL_LSB = 16;
endpackage

`endif
