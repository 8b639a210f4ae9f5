// Cover points of the keypad_scan top level for the coverage target: resets
// mid-scan and mid-event-burst, an event at the reset settings and with GHOST_EN
// on and off, KEYS read after an overflow, a wake press at every column; and the
// coverage database written at the end, for a bench with its own main loop.
module keypad_scan_cover
  import keypad_scan_pkg::*;
#(
  parameter int unsigned COLS           = 4,
  parameter int unsigned APB_ADDR_WIDTH = 12,
  parameter int unsigned DEBOUNCE_MS    = 10
) (
  input logic                                  pclk,
  input logic                                  presetn,
  input logic                                  psel,
  input logic                                  penable,
  input logic                                  pwrite,
  input logic             [APB_ADDR_WIDTH-1:0] paddr,
  input kp_seq_status_t                        seq_regs_status,
  input kp_config_t                            seq_active_config,
  input kp_event_strobe_t                      debounce_fifo_event,
  input logic             [      MAX_ROWS-1:0] burst_pending,
  input logic                                  fifo_regs_overflow
);

  import "DPI-C" function void keypad_scan_cover_write();

  final keypad_scan_cover_write();

  localparam kp_config_t CONFIG_RESET = config_reset(DEBOUNCE_MS, COLS);

  bit              reset_done = 1'b0;
  logic            overflowed_q;
  logic            woken_q;
  logic [COLS-1:0] wake_columns_q;
  logic            keys_read;
  logic            event_valid;

  always @(posedge presetn) reset_done <= 1'b1;

  assign keys_read = psel && !penable && !pwrite
                     && (32'(paddr) & ~32'h3) inside {32'(REG_KEYS0), 32'(REG_KEYS1)};
  assign event_valid = debounce_fifo_event.valid;

  // An overflow since reset; a wake since the last press event; and the
  // columns whose press was the first event after a wake.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      overflowed_q   <= 1'b0;
      woken_q        <= 1'b0;
      wake_columns_q <= '0;
    end else begin
      if (fifo_regs_overflow) overflowed_q <= 1'b1;
      if (seq_regs_status.wake) begin
        woken_q <= 1'b1;
      end else if (event_valid && debounce_fifo_event.word.press) begin
        woken_q <= 1'b0;
        if (woken_q) wake_columns_q[debounce_fifo_event.word.col] <= 1'b1;
      end
    end
  end

  c_top_reset_mid_scan :
  cover property (@(negedge presetn) reset_done && seq_regs_status.scanning);
  c_top_reset_mid_event_burst :
  cover property (@(negedge presetn) reset_done && burst_pending != '0);
  c_top_event_at_defaults :
  cover property (@(posedge pclk) disable iff (!presetn)
    event_valid && seq_active_config.dwell_us == CONFIG_RESET.dwell_us
    && seq_active_config.settle_us == CONFIG_RESET.settle_us
    && seq_active_config.debounce == CONFIG_RESET.debounce);
  c_top_event_ghost_en_on :
  cover property (@(posedge pclk) disable iff (!presetn) event_valid && seq_active_config.ghost_en);
  c_top_event_ghost_en_off :
  cover property (@(posedge pclk) disable iff (!presetn)
    event_valid && !seq_active_config.ghost_en);
  c_top_keys_read_after_overflow :
  cover property (@(posedge pclk) disable iff (!presetn) keys_read && overflowed_q);
  c_top_wake_every_column :
  cover property (@(posedge pclk) disable iff (!presetn) COLS >= 2 && wake_columns_q == '1);

endmodule

bind keypad_scan keypad_scan_cover #(
  .COLS          (COLS),
  .APB_ADDR_WIDTH(APB_ADDR_WIDTH),
  .DEBOUNCE_MS   (DEBOUNCE_MS)
) u_cover (
  .pclk               (pclk),
  .presetn            (presetn),
  .psel               (psel),
  .penable            (penable),
  .pwrite             (pwrite),
  .paddr              (paddr),
  .seq_regs_status    (seq_regs_status),
  .seq_active_config  (seq_active_config),
  .debounce_fifo_event(debounce_fifo_event),
  .burst_pending      (u_debounce.pending_q),
  .fifo_regs_overflow (fifo_regs_overflow)
);
