// Unit test of keypad_scan_apb_regs with its event FIFO at two parameter sets:
// reset values, fields, strobes, clamps, TIMING refusals, unmapped and read-only
// offsets, W1C and set-and-clear races, interrupts, DATA, FLUSH, STATUS, KEYS and
// ACTIVE, then random traffic. Outputs are compared every cycle with the register
// file model, directed reads also with the specification's values.
module tb_apb_regs;
  import keypad_scan_pkg::*;

  `include "kp_model.svh"

  localparam int unsigned DUT_COUNT = 2;
  localparam int unsigned DUT_CLK[DUT_COUNT] = '{400, 13};
  localparam int unsigned DUT_ROWS[DUT_COUNT] = '{4, 8};
  localparam int unsigned DUT_COLS[DUT_COUNT] = '{4, 8};
  localparam int unsigned DUT_DEPTH[DUT_COUNT] = '{16, 4};
  localparam int unsigned DUT_SYNC[DUT_COUNT] = '{2, 8};
  localparam int unsigned DUT_ADDR_W[DUT_COUNT] = '{12, 16};
  localparam int unsigned DUT_DEBOUNCE_MS[DUT_COUNT] = '{10, 63};
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RANDOM_TRANSFERS = 20_000;

  logic                            pclk;
  logic                            presetn    [DUT_COUNT];
  logic                            psel       [DUT_COUNT];
  logic                            penable    [DUT_COUNT];
  logic                            pwrite     [DUT_COUNT];
  logic             [        31:0] paddr      [DUT_COUNT];
  logic             [        31:0] pwdata     [DUT_COUNT];
  logic             [         3:0] pstrb      [DUT_COUNT];
  logic             [         2:0] pprot      [DUT_COUNT];
  logic             [        31:0] prdata     [DUT_COUNT];
  logic                            pready     [DUT_COUNT];
  logic                            pslverr    [DUT_COUNT];
  logic                            irq        [DUT_COUNT];
  // Inputs from the units the bench stands in for.
  kpm_state_e                      seq_state  [DUT_COUNT];
  kp_config_t                      active_in  [DUT_COUNT];
  logic             [   COL_W-1:0] col_in     [DUT_COUNT];
  logic                            wake_in    [DUT_COUNT];
  logic                            ghost_in   [DUT_COUNT];
  logic             [MAX_KEYS-1:0] keys_in    [DUT_COUNT];
  logic                            key_down_in[DUT_COUNT];
  kp_event_strobe_t                push_in    [DUT_COUNT];
  kp_seq_status_t                  status_in  [DUT_COUNT];
  kp_config_t                      config_out [DUT_COUNT];
  logic                            pop_out    [DUT_COUNT];
  logic                            flush_out  [DUT_COUNT];

  for (genvar dut = 0; dut < DUT_COUNT; dut++) begin : g_dut
    localparam int unsigned LEVEL_W = $clog2(DUT_DEPTH[dut] + 1);
    kp_event_t               fifo_head;
    logic                    fifo_valid;
    logic                    fifo_full;
    logic      [LEVEL_W-1:0] fifo_level;
    logic                    fifo_overflow;

    always_comb begin
      status_in[dut]          = '0;
      status_in[dut].scanning = (seq_state[dut] == KPM_SCAN);
      status_in[dut].idle     = (seq_state[dut] == KPM_IDLE);
      status_in[dut].col      = col_in[dut];
      status_in[dut].wake     = wake_in[dut];
    end

    keypad_scan_event_fifo #(
      .FIFO_DEPTH(DUT_DEPTH[dut])
    ) u_fifo (
      .pclk               (pclk),
      .presetn            (presetn[dut]),
      .debounce_fifo_event(push_in[dut]),
      .regs_fifo_pop      (pop_out[dut]),
      .regs_fifo_flush    (flush_out[dut]),
      .fifo_regs_head     (fifo_head),
      .fifo_regs_valid    (fifo_valid),
      .fifo_regs_full     (fifo_full),
      .fifo_regs_level    (fifo_level),
      .fifo_regs_overflow (fifo_overflow)
    );

    keypad_scan_apb_regs #(
      .CLK_MHZ       (DUT_CLK[dut]),
      .ROWS          (DUT_ROWS[dut]),
      .COLS          (DUT_COLS[dut]),
      .FIFO_DEPTH    (DUT_DEPTH[dut]),
      .SYNC_STAGES   (DUT_SYNC[dut]),
      .APB_ADDR_WIDTH(DUT_ADDR_W[dut]),
      .DEBOUNCE_MS   (DUT_DEBOUNCE_MS[dut])
    ) u_dut (
      .pclk                 (pclk),
      .presetn              (presetn[dut]),
      .psel                 (psel[dut]),
      .penable              (penable[dut]),
      .pwrite               (pwrite[dut]),
      .paddr                (paddr[dut][DUT_ADDR_W[dut]-1:0]),
      .pwdata               (pwdata[dut]),
      .pstrb                (pstrb[dut]),
      .pprot                (pprot[dut]),
      .prdata               (prdata[dut]),
      .pready               (pready[dut]),
      .pslverr              (pslverr[dut]),
      .seq_active_config    (active_in[dut]),
      .seq_regs_status      (status_in[dut]),
      .ghost_regs_ghost     (ghost_in[dut]),
      .debounce_regs_keys   (keys_in[dut]),
      .debounce_seq_key_down(key_down_in[dut]),
      .fifo_regs_head       (fifo_head),
      .fifo_regs_valid      (fifo_valid),
      .fifo_regs_full       (fifo_full),
      .fifo_regs_level      (fifo_level),
      .fifo_regs_overflow   (fifo_overflow),
      .regs_seq_config      (config_out[dut]),
      .regs_fifo_pop        (pop_out[dut]),
      .regs_fifo_flush      (flush_out[dut]),
      .irq_o                (irq[dut])
    );
  end

  kpm_regs     regs_models    [DUT_COUNT];
  kpm_seq      seq_models     [DUT_COUNT];
  kpm_ghost    ghost_models   [DUT_COUNT];
  kpm_debounce debounce_models[DUT_COUNT];
  kpm_fifo     fifo_models    [DUT_COUNT];
  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  initial begin
    pclk = 1'b0;
    forever #5 pclk = ~pclk;
  end

  initial begin
    #(64'd10 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic kpm_config_t model_config(kp_config_t value);
    kpm_config_t cfg;
    cfg.idle_scans = value.idle_scans;
    cfg.debounce   = value.debounce;
    cfg.settle_us  = value.settle_us;
    cfg.dwell_us   = value.dwell_us;
    cfg.idle_en    = value.idle_en;
    cfg.ghost_en   = value.ghost_en;
    cfg.enable     = value.enable;
    return cfg;
  endfunction

  function automatic bit [31:0] offset_mask(int dut);
    return 32'((64'h1 << DUT_ADDR_W[dut]) - 1);
  endfunction

  // Every cycle: registered outputs against the model, the stand-in unit
  // models loaded with this cycle's inputs, the model steps, then this
  // cycle's FIFO strobes are compared and the FIFO model steps.
  always @(posedge pclk) begin
    cycle++;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      kpm_regs    regs;
      kpm_event_t push;
      regs = regs_models[dut];
      if (presetn[dut] !== 1'b1) begin
        regs.reset();
        fifo_models[dut].reset();
        continue;
      end
      checks++;
      if (pready[dut] !== regs.pready)
        error($sformatf("dut %0d: pready %b, model %b", dut, pready[dut], regs.pready));
      if (pslverr[dut] !== regs.pslverr) begin
        error($sformatf(
              "dut %0d: pslverr %b at 0x%0h, model %b", dut, pslverr[dut], paddr[dut], regs.pslverr
              ));
      end
      if (regs.prdata_checked && prdata[dut] !== regs.prdata) begin
        error(
          $sformatf(
          "dut %0d: prdata 0x%08h at 0x%0h, model 0x%08h", dut, prdata[dut], paddr[dut], regs.prdata
          ));
      end
      if (irq[dut] !== regs.irq)
        error($sformatf("dut %0d: irq_o %b, model %b", dut, irq[dut], regs.irq));
      if (model_config(config_out[dut]) !== regs.cfg) begin
        error($sformatf("dut %0d: settings %p, model %p", dut, config_out[dut], regs.cfg));
      end
      seq_models[dut].state         = seq_state[dut];
      seq_models[dut].active        = model_config(active_in[dut]);
      seq_models[dut].st_scanning   = status_in[dut].scanning;
      seq_models[dut].st_idle       = status_in[dut].idle;
      seq_models[dut].st_col        = col_in[dut];
      seq_models[dut].st_wake       = wake_in[dut];
      ghost_models[dut].ghost       = ghost_in[dut];
      debounce_models[dut].key_down = key_down_in[dut];
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 8; col++) begin
          debounce_models[dut].state[kpm_key(row, col)] = keys_in[dut][col*8+row];
        end
      end
      regs.step(psel[dut], penable[dut], pwrite[dut], paddr[dut] & offset_mask(dut), pwdata[dut],
                pstrb[dut], seq_models[dut], ghost_models[dut], debounce_models[dut],
                fifo_models[dut]);
      if (pop_out[dut] !== regs.pop_now || flush_out[dut] !== regs.flush_now) begin
        error($sformatf(
              "dut %0d: pop %b flush %b, model %b %b",
              dut,
              pop_out[dut],
              flush_out[dut],
              regs.pop_now,
              regs.flush_now
              ));
      end
      push = '{
        valid: push_in[dut].valid,
        press: push_in[dut].word.press,
        row: push_in[dut].word.row,
        col: push_in[dut].word.col
      };
      fifo_models[dut].step(push, 0, regs.pop_now, regs.flush_now);
    end
  end

  // ------------------------------------------------------------- stimulus
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge pclk);
  endtask

  // One transfer from a drive point; read data and PSLVERR as the access
  // phase shows them. Returns at the drive point after the access phase.
  // read_strobe: a requester that leaves PSTRB and PWDATA set in a read (APB4
  // asks for PSTRB 0); the completer ignores both in reads.
  task automatic transfer(int dut, bit write, bit [31:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit slverr, input bit read_strobe = 1'b0);
    psel[dut]    = 1'b1;
    penable[dut] = 1'b0;
    pwrite[dut]  = write;
    paddr[dut]   = addr & offset_mask(dut);
    pwdata[dut]  = (write || read_strobe) ? wdata : $urandom();
    pstrb[dut]   = (write || read_strobe) ? strb : 4'h0;
    pprot[dut]   = 3'($urandom());
    wait_cycles(1);
    penable[dut] = 1'b1;
    rdata        = prdata[dut];
    slverr       = pslverr[dut];
    wait_cycles(1);
    psel[dut]    = 1'b0;
    penable[dut] = 1'b0;
  endtask

  task automatic expect_read(int dut, bit [31:0] addr, bit [31:0] expected, string what,
                             bit expect_slverr = 1'b0);
    bit [31:0] value;
    bit        slverr;
    transfer(dut, 1'b0, addr, '0, 4'h0, value, slverr);
    checks++;
    if (value !== expected || slverr !== expect_slverr) begin
      error($sformatf(
            "dut %0d: %s: read 0x%08h pslverr %b, expected 0x%08h pslverr %b",
            dut,
            what,
            value,
            slverr,
            expected,
            expect_slverr
            ));
    end
  endtask

  task automatic expect_write(int dut, bit [31:0] addr, bit [31:0] wdata, bit [3:0] strb,
                              bit expect_slverr, string what);
    bit [31:0] value;
    bit        slverr;
    transfer(dut, 1'b1, addr, wdata, strb, value, slverr);
    checks++;
    if (slverr !== expect_slverr) begin
      error($sformatf("dut %0d: %s: pslverr %b, expected %b", dut, what, slverr, expect_slverr));
    end
  endtask

  task automatic pulse_reset(int dut);
    presetn[dut] = 1'b0;
    wait_cycles(2);
    presetn[dut] = 1'b1;
    wait_cycles(1);
  endtask

  task automatic push_event(int dut, bit [6:0] word);
    push_in[dut] = '{valid: 1'b1, word: word};
    wait_cycles(1);
    push_in[dut] = '0;
  endtask

  function automatic bit [63:0] random_keys(int dut);
    bit [63:0] keys;
    keys = '0;
    for (int col = 0; col < DUT_COLS[dut]; col++) begin
      for (int row = 0; row < DUT_ROWS[dut]; row++) keys[col*8+row] = ($urandom_range(3, 0) == 0);
    end
    return keys;
  endfunction

  function automatic kp_config_t random_active(int dut);
    kp_config_t value;
    value.idle_scans = 8'($urandom());
    value.debounce   = 8'($urandom());
    value.settle_us  = 8'($urandom());
    value.dwell_us   = 8'($urandom());
    value.idle_en    = 1'($urandom());
    value.ghost_en   = 1'($urandom());
    value.enable     = (seq_state[dut] != KPM_OFF);
    return value;
  endfunction

  // Reset values and read-only words, with the specification's layouts.
  task automatic reset_values(int dut);
    bit [7:0] debounce_reset;
    debounce_reset = 8'((4 * DUT_DEBOUNCE_MS[dut] + DUT_COLS[dut] - 1) / DUT_COLS[dut]);
    expect_read(dut, 32'h000, 32'h4B50_0100, "ID");
    expect_read(dut, 32'h003, 32'h4B50_0100, "ID with paddr[1:0] = 3");
    expect_read(dut, 32'h004, {16'(DUT_DEPTH[dut]), 16'(DUT_CLK[dut])}, "PARAM0");
    expect_read(
      dut, 32'h008, {
      10'h0, 6'(DUT_DEBOUNCE_MS[dut]), 4'h0, 4'(DUT_SYNC[dut]), 4'(DUT_COLS[dut]), 4'(DUT_ROWS[dut])
      }, "PARAM1");
    expect_read(dut, 32'h010, {8'h0, 8'd64, debounce_reset, 8'h02}, "CONFIG at reset");
    expect_read(dut, 32'h014, 32'h0000_0AFA, "TIMING at reset");
    expect_read(dut, 32'h020, 32'h0, "CMD reads 0");
    expect_read(dut, 32'h024, 32'h0000_0001, "STATUS at reset, nothing to report");
    expect_read(dut, 32'h028, 32'h0, "IRQ_STATUS at reset");
    expect_read(dut, 32'h02C, 32'h0, "IRQ_ENABLE at reset");
    expect_read(dut, 32'h030, 32'h1, "IRQ_LEVEL at reset");
    expect_read(dut, 32'h034, 32'h0, "DATA when empty");
    expect_read(dut, 32'h038, 32'h0, "KEYS0 at reset");
    expect_read(dut, 32'h03C, 32'h0, "KEYS1 at reset");
  endtask

  task automatic settings(int dut);
    expect_write(dut, 32'h010, 32'hFFFF_FFFF, 4'hF, 1'b0, "CONFIG all ones");
    expect_read(dut, 32'h010, 32'h00FF_FF07, "CONFIG, reserved bits 0");
    expect_write(dut, 32'h010, 32'h0, 4'hF, 1'b0, "CONFIG 0");
    expect_read(dut, 32'h010, 32'h0001_0100, "CONFIG, DEBOUNCE and IDLE_SCANS 0 store 1");
    expect_write(dut, 32'h010, 32'h1234_5678, 4'b0010, 1'b0, "CONFIG byte 1");
    expect_read(dut, 32'h010, 32'h0001_5600, "CONFIG after byte 1");
    expect_write(dut, 32'h010, 32'h12AB_00FF, 4'b1100, 1'b0, "CONFIG bytes 2 and 3");
    expect_read(dut, 32'h010, 32'h00AB_5600, "CONFIG after bytes 2 and 3");
    expect_write(dut, 32'h010, 32'hFFFF_FFFF, 4'b0000, 1'b0, "CONFIG with no strobe");
    expect_read(dut, 32'h010, 32'h00AB_5600, "CONFIG after no strobe");
    expect_write(dut, 32'h010, 32'h0000_0005, 4'b0001, 1'b0, "CONFIG byte 0");
    expect_read(dut, 32'h010, 32'h00AB_5605, "CONFIG after byte 0");
    expect_write(dut, 32'h010, 32'h0000_0000, 4'b0010, 1'b0, "CONFIG DEBOUNCE 0 by strobe");
    expect_read(dut, 32'h010, 32'h00AB_0105, "CONFIG DEBOUNCE clamped on the merged value");
    // TIMING: SETTLE_US 0 or not below DWELL_US refused on the merged value.
    expect_write(dut, 32'h014, 32'h0000_0010, 4'hF, 1'b1, "TIMING settle 0");
    expect_write(dut, 32'h014, 32'h0000_0505, 4'hF, 1'b1, "TIMING settle = dwell");
    expect_write(dut, 32'h014, 32'h0000_0605, 4'hF, 1'b1, "TIMING settle > dwell");
    expect_read(dut, 32'h014, 32'h0000_0AFA, "TIMING unchanged by refusals");
    expect_write(dut, 32'h014, 32'hFFFF_0405, 4'hF, 1'b0, "TIMING 4 in 5");
    expect_read(dut, 32'h014, 32'h0000_0405, "TIMING 4 in 5, reserved bits 0");
    expect_write(dut, 32'h014, 32'h0000_0004, 4'b0001, 1'b1, "TIMING dwell 4 under settle 4");
    expect_write(dut, 32'h014, 32'h0000_0009, 4'b0001, 1'b0, "TIMING dwell 9");
    expect_write(dut, 32'h014, 32'h0000_0900, 4'b0010, 1'b1, "TIMING settle 9 at dwell 9");
    expect_write(dut, 32'h014, 32'h0000_0000, 4'b0010, 1'b1, "TIMING settle 0 by strobe");
    expect_write(dut, 32'h014, 32'h0000_0800, 4'b0010, 1'b0, "TIMING settle 8");
    expect_read(dut, 32'h014, 32'h0000_0809, "TIMING after strobed writes");
    expect_write(dut, 32'h014, 32'h0000_0102, 4'hF, 1'b0, "TIMING smallest");
    expect_read(dut, 32'h014, 32'h0000_0102, "TIMING smallest");
    expect_write(dut, 32'h014, 32'h0000_FEFF, 4'hF, 1'b0, "TIMING largest");
    expect_read(dut, 32'h014, 32'h0000_FEFF, "TIMING largest");
    // Reads with write strobes left on: no write, no refusal.
    begin
      bit [31:0] value;
      bit        slverr;
      transfer(dut, 1'b0, 32'h014, 32'h0000_0000, 4'hF, value, slverr, 1'b1);
      checks++;
      if (value !== 32'h0000_FEFF || slverr !== 1'b0) begin
        error($sformatf("dut %0d: TIMING read with PSTRB set: 0x%08h pslverr %b", dut, value, slverr
              ));
      end
      transfer(dut, 1'b0, 32'h010, 32'h0000_0000, 4'hF, value, slverr, 1'b1);
    end
    expect_read(dut, 32'h014, 32'h0000_FEFF, "TIMING after strobed reads");
    expect_read(dut, 32'h010, 32'h00AB_0105, "CONFIG after strobed reads");
    // IRQ_LEVEL clamps and IRQ_ENABLE width.
    expect_write(dut, 32'h030, 32'h0, 4'hF, 1'b0, "IRQ_LEVEL 0");
    expect_read(dut, 32'h030, 32'h1, "IRQ_LEVEL 0 stores 1");
    expect_write(dut, 32'h030, 32'h1FF, 4'hF, 1'b0, "IRQ_LEVEL 511");
    expect_read(dut, 32'h030, DUT_DEPTH[dut], "IRQ_LEVEL above FIFO_DEPTH");
    expect_write(dut, 32'h030, 32'h0000_0003, 4'b0001, 1'b0, "IRQ_LEVEL 3 by byte 0");
    expect_read(dut, 32'h030, 32'h3 > DUT_DEPTH[dut] ? DUT_DEPTH[dut] : 32'h3, "IRQ_LEVEL 3");
    expect_write(dut, 32'h030, 32'h0000_0100, 4'b0010, 1'b0, "IRQ_LEVEL bit 8 by byte 1");
    expect_read(dut, 32'h030, DUT_DEPTH[dut], "IRQ_LEVEL 259 clamped");
    expect_write(dut, 32'h030, 32'h1, 4'hF, 1'b0, "IRQ_LEVEL 1");
    expect_write(dut, 32'h02C, 32'hFFFF_FFFF, 4'b1110, 1'b0, "IRQ_ENABLE without byte 0");
    expect_read(dut, 32'h02C, 32'h0, "IRQ_ENABLE unchanged without byte 0");
    expect_write(dut, 32'h02C, 32'hFFFF_FFFF, 4'hF, 1'b0, "IRQ_ENABLE all");
    expect_read(dut, 32'h02C, 32'hF, "IRQ_ENABLE reads its four bits");
    expect_write(dut, 32'h02C, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE none");
  endtask

  task automatic offsets(int dut);
    bit [31:0] unmapped[] = '{32'h00C, 32'h040, 32'h044, 32'h100, 32'h800, 32'hFFC};
    foreach (unmapped[i]) begin
      expect_read(dut, unmapped[i], 32'h0, $sformatf("unmapped 0x%03h", unmapped[i]), 1'b1);
      expect_write(dut, unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1, "unmapped write");
    end
    if (DUT_ADDR_W[dut] > 12) begin
      // Address bits above the map are decoded: 0x1010 is not CONFIG.
      expect_write(dut, 32'h1010, 32'h0000_0001, 4'hF, 1'b1, "write at 0x1010");
      expect_read(dut, 32'h1000, 32'h0, "read at 0x1000", 1'b1);
      expect_read(dut, 32'h010, 32'h00AB_0105, "CONFIG after a write at 0x1010");
    end
    // Read-only registers take writes without PSLVERR and without effect.
    expect_write(dut, 32'h000, 32'h0, 4'hF, 1'b0, "ID write");
    expect_write(dut, 32'h008, 32'h0, 4'hF, 1'b0, "PARAM1 write");
    expect_write(dut, 32'h018, 32'h0, 4'hF, 1'b0, "ACTIVE_CONFIG write");
    expect_write(dut, 32'h024, 32'hFFFF_FFFF, 4'hF, 1'b0, "STATUS write");
    expect_write(dut, 32'h034, 32'hFFFF_FFFF, 4'hF, 1'b0, "DATA write");
    expect_write(dut, 32'h03C, 32'hFFFF_FFFF, 4'hF, 1'b0, "KEYS1 write");
    expect_read(dut, 32'h000, 32'h4B50_0100, "ID after a write");
    expect_read(dut, 32'h010, 32'h00AB_0105, "CONFIG after read-only writes");
  endtask

  // STATUS, KEYS and ACTIVE views from the unit inputs.
  task automatic views(int dut);
    for (int i = 0; i < 8; i++) begin
      bit [63:0] keys;
      seq_state[dut] = kpm_state_e'(i % 3);
      col_in[dut] = (seq_state[dut] == KPM_SCAN) ? COL_W'($urandom_range(DUT_COLS[dut] - 1, 0)) :
        '0;
      ghost_in[dut] = i[0];
      keys = random_keys(dut);
      keys_in[dut] = keys;
      key_down_in[dut] = (keys != 0);
      active_in[dut] = random_active(dut);
      wait_cycles(1);
      expect_read(dut, 32'h024, {
                  7'h0,
                  9'(fifo_models[dut].level()),
                  5'h0,
                  col_in[dut],
                  2'h0,
                  key_down_in[dut],
                  ghost_in[dut],
                  seq_state[dut] == KPM_IDLE,
                  seq_state[dut] == KPM_SCAN,
                  fifo_models[dut].full(),
                  !fifo_models[dut].valid()
                  }, "STATUS fields");
      expect_read(dut, 32'h038, keys[31:0], "KEYS0");
      expect_read(dut, 32'h03C, keys[63:32], "KEYS1");
      expect_read(dut, 32'h018, {
                  8'h0,
                  active_in[dut].idle_scans,
                  active_in[dut].debounce,
                  5'h0,
                  active_in[dut].idle_en,
                  active_in[dut].ghost_en,
                  active_in[dut].enable
                  }, "ACTIVE_CONFIG");
      expect_read(dut, 32'h01C, {16'h0, active_in[dut].settle_us, active_in[dut].dwell_us},
                  "ACTIVE_TIMING");
    end
  endtask

  // Sticky sources, W1C, a set racing a clear, the level source and irq_o.
  task automatic interrupts(int dut);
    expect_write(dut, 32'h02C, 32'hF, 4'hF, 1'b0, "IRQ_ENABLE all");
    ghost_in[dut] = 1'b0;
    wait_cycles(3);
    ghost_in[dut] = 1'b1;
    wait_cycles(3);
    expect_read(dut, 32'h028, 32'h2, "GHOST set by STATUS.GHOST rising");
    checks++;
    if (irq[dut] !== 1'b1) error($sformatf("dut %0d: irq_o low with GHOST set and enabled", dut));
    expect_write(dut, 32'h028, 32'h2, 4'hF, 1'b0, "W1C GHOST, GHOST still high");
    expect_read(dut, 32'h028, 32'h0, "GHOST cleared while STATUS.GHOST stays 1");
    wake_in[dut] = 1'b1;
    wait_cycles(1);
    wake_in[dut] = 1'b0;
    wait_cycles(1);
    expect_read(dut, 32'h028, 32'h4, "WAKE set by the wake strobe");
    expect_write(dut, 32'h028, 32'h4, 4'b0010, 1'b0, "W1C WAKE without pstrb[0]");
    expect_read(dut, 32'h028, 32'h4, "WAKE kept without pstrb[0]");
    // A wake strobe in the access phase of its W1C: the bit stays set.
    psel[dut]    = 1'b1;
    penable[dut] = 1'b0;
    pwrite[dut]  = 1'b1;
    paddr[dut]   = 32'h028;
    pwdata[dut]  = 32'h4;
    pstrb[dut]   = 4'hF;
    wait_cycles(1);
    penable[dut] = 1'b1;
    wake_in[dut] = 1'b1;
    wait_cycles(1);
    psel[dut]    = 1'b0;
    penable[dut] = 1'b0;
    wake_in[dut] = 1'b0;
    wait_cycles(1);
    expect_read(dut, 32'h028, 32'h4, "WAKE set and cleared in one cycle stays set");
    expect_write(dut, 32'h028, 32'hF, 4'hF, 1'b0, "W1C all");
    // The level source: FIFO level against IRQ_LEVEL, not sticky.
    expect_write(dut, 32'h030, 32'h2, 4'hF, 1'b0, "IRQ_LEVEL 2");
    push_event(dut, 7'h5A);
    wait_cycles(2);
    expect_read(dut, 32'h028, 32'h0, "FIFO_LEVEL below its threshold");
    push_event(dut, 7'h21);
    wait_cycles(2);
    expect_read(dut, 32'h028, 32'h8, "FIFO_LEVEL at its threshold");
    expect_write(dut, 32'h02C, 32'h8, 4'hF, 1'b0, "IRQ_ENABLE FIFO_LEVEL only");
    wait_cycles(2);
    checks++;
    if (irq[dut] !== 1'b1) error($sformatf("dut %0d: irq_o low at the FIFO level", dut));
    // DATA pops the oldest event; an empty read pops nothing.
    expect_read(dut, 32'h034, 32'h8000_0132, "DATA first event (press, row 3, column 2)");
    expect_read(dut, 32'h034, 32'h8000_0041, "DATA second event (release, row 4, column 1)");
    expect_read(dut, 32'h034, 32'h0, "DATA when drained");
    // Overflow: pushes into a full FIFO.
    for (int i = 0; i <= DUT_DEPTH[dut]; i++) push_event(dut, 7'(i));
    wait_cycles(2);
    expect_read(dut, 32'h028, 32'h9, "OVERFLOW and FIFO_LEVEL");
    // FLUSH needs pstrb[0] and bit 0.
    expect_write(dut, 32'h020, 32'h1, 4'b0010, 1'b0, "FLUSH without pstrb[0]");
    expect_read(dut, 32'h034, 32'h8000_0000, "DATA after a FLUSH without pstrb[0]");
    expect_write(dut, 32'h020, 32'h2, 4'hF, 1'b0, "CMD without bit 0");
    expect_write(dut, 32'h020, 32'h1, 4'b0001, 1'b0, "FLUSH");
    expect_read(dut, 32'h034, 32'h0, "DATA after FLUSH");
    expect_read(dut, 32'h028, 32'h1, "OVERFLOW kept by FLUSH");
    expect_write(dut, 32'h028, 32'h1, 4'hF, 1'b0, "W1C OVERFLOW");
    expect_write(dut, 32'h030, 32'h1, 4'hF, 1'b0, "IRQ_LEVEL 1");
    expect_write(dut, 32'h02C, 32'h0, 4'hF, 1'b0, "IRQ_ENABLE none");
  endtask

  task automatic random_traffic(int dut, int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit          [31:0] addr;
      bit          [31:0] value;
      bit                 slverr;
      int unsigned        choice;
      choice = $urandom_range(99, 0);
      if (choice < 12) seq_state[dut] = kpm_state_e'($urandom_range(2, 0));
      if (choice < 20) begin
        col_in[dut] = (seq_state[dut] == KPM_SCAN) ? COL_W'($urandom_range(DUT_COLS[dut] - 1, 0)) :
          '0;
        active_in[dut] = random_active(dut);
      end
      if (choice >= 20 && choice < 30) ghost_in[dut] = $urandom_range(1, 0);
      if (choice >= 30 && choice < 40) begin
        keys_in[dut]     = random_keys(dut);
        key_down_in[dut] = (keys_in[dut] != 0);
      end
      wake_in[dut] = (choice >= 40 && choice < 46);
      push_in[dut] = '{valid: (choice >= 50 && choice < 75), word: 7'($urandom())};
      if (choice == 99 && $urandom_range(9, 0) == 0) begin
        push_in[dut] = '0;
        wake_in[dut] = 1'b0;
        pulse_reset(dut);
      end
      // Mostly mapped offsets, any byte address; some beyond the map.
      addr = ($urandom_range(9, 0) == 0) ? $urandom() :
        32'($urandom_range(16, 0) * 4) | 32'($urandom_range(3, 0));
      if ($urandom_range(1, 0) == 1) begin
        transfer(dut, $urandom_range(1, 0), addr, $urandom(), 4'($urandom()), value, slverr,
                 ($urandom_range(3, 0) == 0));
        push_in[dut] = '0;
        wake_in[dut] = 1'b0;
      end else begin
        wait_cycles(1);
      end
    end
    push_in[dut] = '0;
    wake_in[dut] = 1'b0;
  endtask

  task automatic run_dut(int dut);
    reset_values(dut);
    settings(dut);
    offsets(dut);
    views(dut);
    seq_state[dut]        = KPM_OFF;
    col_in[dut]           = '0;
    active_in[dut].enable = 1'b0;
    interrupts(dut);
    ghost_in[dut]    = 1'b0;
    keys_in[dut]     = '0;
    key_down_in[dut] = 1'b0;
    pulse_reset(dut);
    reset_values(dut);
    random_traffic(dut, RANDOM_TRANSFERS);
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    checks = 0;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      regs_models[dut] = new(
        DUT_CLK[dut],
        DUT_ROWS[dut],
        DUT_COLS[dut],
        DUT_DEPTH[dut],
        DUT_SYNC[dut],
        DUT_DEBOUNCE_MS[dut]
      );
      seq_models[dut] = new(DUT_CLK[dut], DUT_ROWS[dut], DUT_COLS[dut], DUT_SYNC[dut],
                            regs_models[dut].reset_config);
      ghost_models[dut] = new(DUT_ROWS[dut], DUT_COLS[dut]);
      debounce_models[dut] = new(DUT_ROWS[dut], DUT_COLS[dut]);
      fifo_models[dut] = new(DUT_DEPTH[dut]);
      presetn[dut] = 1'b0;
      psel[dut] = 1'b0;
      penable[dut] = 1'b0;
      pwrite[dut] = 1'b0;
      paddr[dut] = '0;
      pwdata[dut] = '0;
      pstrb[dut] = '0;
      pprot[dut] = '0;
      seq_state[dut] = KPM_OFF;
      active_in[dut] = '0;
      col_in[dut] = '0;
      wake_in[dut] = 1'b0;
      ghost_in[dut] = 1'b0;
      keys_in[dut] = '0;
      key_down_in[dut] = 1'b0;
      push_in[dut] = '0;
    end
    wait_cycles(4);
    for (int dut = 0; dut < DUT_COUNT; dut++) presetn[dut] = 1'b1;
    wait_cycles(2);
    fork
      run_dut(0);
      run_dut(1);
    join
    wait_cycles(16);
    $display("%0d checks, %0d errors, set-and-clear races %0d, %0d", checks, errors,
             regs_models[0].set_clear_races, regs_models[1].set_clear_races);
    if (errors == 0) $display("TEST PASSED: register file");
    else $display("TEST FAILED: register file: %0d errors", errors);
    $finish;
  end
endmodule
