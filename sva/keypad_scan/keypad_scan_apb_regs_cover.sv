// Cover points of keypad_scan_apb_regs for the coverage target: a read of every
// register, every write kind, strobes, unmapped offsets, W1C, set-and-clear,
// DATA empty and popped, every clamp, both TIMING refusals, every interrupt
// source and irq_o rising.
module keypad_scan_apb_regs_cover
  import keypad_scan_pkg::*;
#(
  parameter int unsigned FIFO_DEPTH = 16
) (
  input logic        pclk,
  input logic        presetn,
  input logic        apb_read_setup,
  input logic        apb_write_setup,
  input logic [31:0] apb_offset,
  input logic        offset_mapped,
  input logic        timing_refused,
  input logic [ 7:0] settle_merged,
  input logic [ 3:0] pstrb,
  input logic [31:0] pwdata,
  input logic        write_config_q,
  input logic        write_irq_status_q,
  input logic        write_irq_level_q,
  input logic [ 7:0] debounce_merged,
  input logic [ 7:0] idle_scans_merged,
  input logic [ 2:0] irq_sticky_set,
  input logic [ 2:0] irq_sticky_clear,
  input logic [ 2:0] irq_sticky_q,
  input logic [ 8:0] irq_level_q,
  input logic        irq_level_reached,
  input logic [ 3:0] irq_enable_q,
  input logic        fifo_regs_valid,
  input logic        regs_fifo_pop,
  input logic        regs_fifo_flush,
  input logic        irq_o
);

  logic [8:0] irq_level_merged;
  logic       writable;

  // IRQ_LEVEL as written, before the clamps.
  always_comb begin
    irq_level_merged[7:0] = pstrb[0] ? pwdata[7:0] : irq_level_q[7:0];
    irq_level_merged[8]   = pstrb[1] ? pwdata[8] : irq_level_q[8];
  end

  assign writable = apb_offset inside {32'(REG_CONFIG), 32'(REG_TIMING), 32'(REG_CMD),
                                       32'(REG_IRQ_STATUS), 32'(REG_IRQ_ENABLE),
                                       32'(REG_IRQ_LEVEL)};

  c_regs_read_id :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_ID));
  c_regs_read_param0 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_PARAM0));
  c_regs_read_param1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_PARAM1));
  c_regs_read_config :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_CONFIG));
  c_regs_read_timing :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_TIMING));
  c_regs_read_active_config :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_ACTIVE_CONFIG));
  c_regs_read_active_timing :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_ACTIVE_TIMING));
  c_regs_read_cmd :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_CMD));
  c_regs_read_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_STATUS));
  c_regs_read_irq_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_IRQ_STATUS));
  c_regs_read_irq_enable :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_IRQ_ENABLE));
  c_regs_read_irq_level :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_IRQ_LEVEL));
  c_regs_read_data :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_DATA) && fifo_regs_valid);
  c_regs_read_keys0 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_KEYS0));
  c_regs_read_keys1 :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_KEYS1));

  c_regs_write_config :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_CONFIG));
  c_regs_write_timing :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_TIMING) && !timing_refused);
  c_regs_write_flush :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_flush);
  c_regs_write_irq_status :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_IRQ_STATUS));
  c_regs_write_irq_enable :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_IRQ_ENABLE));
  c_regs_write_irq_level :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && apb_offset == 32'(REG_IRQ_LEVEL));
  c_regs_write_read_only :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && offset_mapped && !writable);
  c_regs_write_partial_strobe :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && writable && pstrb != 4'h0 && pstrb != 4'hF);
  c_regs_write_no_strobe :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_write_setup && writable && pstrb == 4'h0);

  c_regs_unmapped_read :
  cover property (@(posedge pclk) disable iff (!presetn) apb_read_setup && !offset_mapped);
  c_regs_unmapped_write :
  cover property (@(posedge pclk) disable iff (!presetn) apb_write_setup && !offset_mapped);

  c_regs_w1c :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_irq_status_q && (irq_sticky_q & irq_sticky_clear) != '0);
  c_regs_set_and_clear :
  cover property (@(posedge pclk) disable iff (!presetn) (irq_sticky_set & irq_sticky_clear) != '0);
  c_regs_data_read_empty :
  cover property (@(posedge pclk) disable iff (!presetn)
    apb_read_setup && apb_offset == 32'(REG_DATA) && !fifo_regs_valid);
  c_regs_data_pop :
  cover property (@(posedge pclk) disable iff (!presetn) regs_fifo_pop);

  c_regs_clamp_debounce :
  cover property (@(posedge pclk) disable iff (!presetn) write_config_q && debounce_merged == '0);
  c_regs_clamp_idle_scans :
  cover property (@(posedge pclk) disable iff (!presetn) write_config_q && idle_scans_merged == '0);
  c_regs_clamp_irq_level_zero :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_irq_level_q && irq_level_merged == '0);
  c_regs_clamp_irq_level_depth :
  cover property (@(posedge pclk) disable iff (!presetn)
    write_irq_level_q && irq_level_merged > 9'(FIFO_DEPTH));
  c_regs_timing_refused_settle_zero :
  cover property (@(posedge pclk) disable iff (!presetn) timing_refused && settle_merged == '0);
  c_regs_timing_refused_settle_dwell :
  cover property (@(posedge pclk) disable iff (!presetn) timing_refused && settle_merged != '0);

  c_regs_irq_overflow :
  cover property (@(posedge pclk) disable iff (!presetn) irq_sticky_set[IRQ_OVERFLOW]);
  c_regs_irq_ghost :
  cover property (@(posedge pclk) disable iff (!presetn) irq_sticky_set[IRQ_GHOST]);
  c_regs_irq_wake :
  cover property (@(posedge pclk) disable iff (!presetn) irq_sticky_set[IRQ_WAKE]);
  c_regs_irq_fifo_level :
  cover property (@(posedge pclk) disable iff (!presetn)
    irq_level_reached && irq_enable_q[IRQ_FIFO_LEVEL] && irq_level_q > 9'd1);
  c_regs_irq_raised :
  cover property (@(posedge pclk) disable iff (!presetn) $rose(irq_o));

endmodule

bind keypad_scan_apb_regs keypad_scan_apb_regs_cover #(
  .FIFO_DEPTH(FIFO_DEPTH)
) u_apb_regs_cover (
  .pclk              (pclk),
  .presetn           (presetn),
  .apb_read_setup    (apb_read_setup),
  .apb_write_setup   (apb_write_setup),
  .apb_offset        (apb_offset),
  .offset_mapped     (offset_mapped),
  .timing_refused    (timing_refused),
  .settle_merged     (settle_merged),
  .pstrb             (pstrb),
  .pwdata            (pwdata),
  .write_config_q    (write_config_q),
  .write_irq_status_q(write_irq_status_q),
  .write_irq_level_q (write_irq_level_q),
  .debounce_merged   (debounce_merged),
  .idle_scans_merged (idle_scans_merged),
  .irq_sticky_set    (irq_sticky_set),
  .irq_sticky_clear  (irq_sticky_clear),
  .irq_sticky_q      (irq_sticky_q),
  .irq_level_q       (irq_level_q),
  .irq_level_reached (irq_level_reached),
  .irq_enable_q      (irq_enable_q),
  .fifo_regs_valid   (fifo_regs_valid),
  .regs_fifo_pop     (regs_fifo_pop),
  .regs_fifo_flush   (regs_fifo_flush),
  .irq_o             (irq_o)
);
