// Cover points of keypad_scan_sync_cell for the coverage target: a reset that
// finds a 0 in the chain (the chain returns to its reset value, 1 for the
// rows), and an input edge reaching the output after exactly STAGES cycles at
// STAGES 2 and 8.
module keypad_scan_sync_cell_cover #(
  parameter int unsigned STAGES      = 2,
  parameter logic        RESET_VALUE = 1'b1
) (
  input logic              pclk,
  input logic              presetn,
  input logic              async_i,
  input logic              sync_o,
  input logic [STAGES-1:0] sync_stage_q
);

  // Set by the first reset release: a reset edge before it finds a state
  // that no reset has defined yet.
  bit              reset_done = 1'b0;
  // The input of the last STAGES + 1 cycles (bit k: k + 1 cycles ago) and
  // the output of the last cycle.
  logic [STAGES:0] async_past_q;
  logic            sync_past_q;
  logic            edge_through;

  always @(posedge presetn) reset_done <= 1'b1;

  always_ff @(posedge pclk) begin
    async_past_q <= {async_past_q[STAGES-1:0], async_i};
    sync_past_q  <= sync_o;
  end

  // The output moves now and the input moved STAGES cycles ago, in the same
  // direction.
  assign edge_through = (sync_o != sync_past_q) && (sync_o == async_past_q[STAGES-1])
                        && (async_past_q[STAGES-1] != async_past_q[STAGES]);

  if (RESET_VALUE == 1'b1) begin : g_reset_one
    c_sync_reset_to_one :
    cover property (@(negedge presetn) reset_done && (sync_stage_q != '1));
  end

  if (STAGES == 2) begin : g_stages_2
    c_sync_delay_stages_2 :
    cover property (@(posedge pclk) disable iff (!presetn) edge_through);
  end

  if (STAGES == 8) begin : g_stages_8
    c_sync_delay_stages_8 :
    cover property (@(posedge pclk) disable iff (!presetn) edge_through);
  end

endmodule

bind keypad_scan_sync_cell keypad_scan_sync_cell_cover #(
  .STAGES     (STAGES),
  .RESET_VALUE(RESET_VALUE)
) u_sync_cell_cover (
  .pclk        (pclk),
  .presetn     (presetn),
  .async_i     (async_i),
  .sync_o      (sync_o),
  .sync_stage_q(sync_stage_q)
);
