// Cycle reference model of keypad_scan, written from its specification: one
// class per unit (scan sequencer, ghost guard, debouncer, event FIFO,
// register file) and the block that chains them. A step takes the inputs of
// one cycle and moves every flop to the next cycle; the unit benches use the
// unit classes alone, the top level the whole block.
`ifndef KP_MODEL_SVH
`define KP_MODEL_SVH

// Settings as CONFIG and TIMING hold them (and the active copy).
typedef struct packed {
  bit [7:0] idle_scans;
  bit [7:0] debounce;
  bit [7:0] settle_us;
  bit [7:0] dwell_us;
  bit       idle_en;
  bit       ghost_en;
  bit       enable;
} kpm_config_t;

typedef struct packed {
  bit       valid;
  bit [2:0] col;
  bit [7:0] rows;
} kpm_sample_t;

typedef struct packed {
  bit       valid;
  bit [2:0] col;
  bit [7:0] rows;
  bit [7:0] guard;
} kpm_guarded_t;

typedef struct packed {
  bit       valid;
  bit       press;
  bit [2:0] row;
  bit [2:0] col;
} kpm_event_t;

typedef enum bit [1:0] {
  KPM_OFF,
  KPM_SCAN,
  KPM_IDLE
} kpm_state_e;

// Key (row, column) in the model's bit vectors is bit row * 8 + column.
function automatic int unsigned kpm_key(int unsigned row, int unsigned col);
  return row * 8 + col;
endfunction

// ----------------------------------------------------------------- sequencer
class kpm_seq;
  int unsigned       clk_mhz;
  int unsigned       rows;
  int unsigned       cols;
  int unsigned       sync_stages;

  // Synchronizer chain: sync_hist[k] is the pin level k + 1 cycles back.
  bit          [7:0] sync_hist     [8];
  kpm_state_e        state;
  int unsigned       presc;
  int unsigned       dwell_count;
  int unsigned       settle_count;
  bit                sample_due;
  int unsigned       col;
  bit                any_pressed;
  int unsigned       idle_count;
  kpm_config_t       active;
  // Registered outputs.
  bit          [7:0] col_oe;
  kpm_sample_t       sample;
  bit                st_scanning;
  bit                st_idle;
  bit          [2:0] st_col;
  bit                st_wake;
  // Bookkeeping for the benches (not outputs): cycle of each tick that took a
  // sample, scans started, idle entries and wakes.
  int unsigned       scans_started;
  int unsigned       idle_entries;
  int unsigned       wakes;
  int unsigned       samples;

  function new(int unsigned clk_mhz, int unsigned rows, int unsigned cols, int unsigned sync_stages,
               kpm_config_t reset_config);
    this.clk_mhz     = clk_mhz;
    this.rows        = rows;
    this.cols        = cols;
    this.sync_stages = sync_stages;
    reset(reset_config);
  endfunction

  function void reset(kpm_config_t reset_config);
    foreach (sync_hist[k]) sync_hist[k] = 8'hFF;
    state         = KPM_OFF;
    presc         = clk_mhz - 1;
    dwell_count   = 0;
    settle_count  = 0;
    sample_due    = 1'b0;
    col           = 0;
    any_pressed   = 1'b0;
    idle_count    = 0;
    active        = reset_config;
    active.enable = 1'b0;
    col_oe        = '0;
    sample        = '0;
    st_scanning   = 1'b0;
    st_idle       = 1'b0;
    st_col        = '0;
    st_wake       = 1'b0;
    scans_started = 0;
    idle_entries  = 0;
    wakes         = 0;
    samples       = 0;
  endfunction

  function bit [7:0] row_mask();
    return 8'((16'h1 << rows) - 1);
  endfunction

  function bit [7:0] col_mask();
    return 8'((16'h1 << cols) - 1);
  endfunction

  // ACTIVE_CONFIG as the register file sees it: ENABLE from the state.
  function kpm_config_t active_view();
    kpm_config_t view;
    view        = active;
    view.enable = (state != KPM_OFF);
    return view;
  endfunction

  // Rows read pressed through the synchronizers in this cycle.
  function bit [7:0] rows_pressed();
    return ~sync_hist[sync_stages-1] & row_mask();
  endfunction

  // One cycle: stored settings, row pins and the debouncer's key-down flag
  // of this cycle.
  function void step(kpm_config_t cfg, bit [7:0] pins, bit key_down);
    bit         [7:0] pressed;
    bit               tick;
    bit               start;
    kpm_state_e       state_next;
    bit         [7:0] col_oe_next;
    pressed     = rows_pressed();
    start       = 1'b0;
    state_next  = state;
    col_oe_next = col_oe;
    sample      = '0;
    st_wake     = 1'b0;
    case (state)
      KPM_OFF: begin
        presc = clk_mhz - 1;
        if (cfg.enable) start = 1'b1;
      end
      KPM_IDLE: begin
        presc = clk_mhz - 1;
        if (!cfg.enable) begin
          state_next  = KPM_OFF;
          col_oe_next = '0;
        end else if (pressed != 0) begin
          start      = 1'b1;
          st_wake    = 1'b1;
          idle_count = 0;
          wakes++;
        end
      end
      default: begin
        tick  = (presc == 0);
        presc = tick ? clk_mhz - 1 : presc - 1;
        if (tick) begin
          if (sample_due) begin
            if (settle_count == 0) begin
              sample      = '{valid: 1'b1, col: 3'(col), rows: pressed};
              any_pressed = any_pressed || (pressed != 0);
              sample_due  = 1'b0;
              samples++;
            end else begin
              settle_count--;
            end
          end
          if (dwell_count == 0) begin
            if (col == cols - 1) begin
              // Scan end: the idle count first, then the priority order.
              int unsigned count_next;
              bit          idle_due;
              count_next = 0;
              if (active.idle_en && !any_pressed && !key_down) count_next = idle_count + 1;
              idle_due   = active.idle_en && (count_next >= active.idle_scans);
              idle_count = idle_due ? 0 : count_next;
              if (!cfg.enable) begin
                state_next  = KPM_OFF;
                col_oe_next = '0;
              end else if (idle_due) begin
                state_next  = KPM_IDLE;
                col_oe_next = col_mask();
                idle_entries++;
              end else begin
                start = 1'b1;
              end
            end else begin
              col++;
              dwell_count  = active.dwell_us - 1;
              settle_count = active.settle_us - 1;
              sample_due   = 1'b1;
              col_oe_next  = 8'(1) << col;
            end
          end else begin
            dwell_count--;
          end
        end
      end
    endcase
    if (start) begin
      state_next        = KPM_SCAN;
      active.idle_scans = cfg.idle_scans;
      active.debounce   = cfg.debounce;
      active.settle_us  = cfg.settle_us;
      active.dwell_us   = cfg.dwell_us;
      active.idle_en    = cfg.idle_en;
      active.ghost_en   = cfg.ghost_en;
      col               = 0;
      dwell_count       = cfg.dwell_us - 1;
      settle_count      = cfg.settle_us - 1;
      sample_due        = 1'b1;
      any_pressed       = 1'b0;
      presc             = clk_mhz - 1;
      col_oe_next       = 8'h01;
      scans_started++;
    end
    state       = state_next;
    col_oe      = col_oe_next;
    st_scanning = (state == KPM_SCAN);
    st_idle     = (state == KPM_IDLE);
    st_col      = (state == KPM_SCAN) ? 3'(col) : 3'd0;
    for (int k = 7; k > 0; k--) sync_hist[k] = sync_hist[k-1];
    sync_hist[0] = pins;
  endfunction
endclass

// --------------------------------------------------------------- ghost guard
class kpm_ghost;
  int unsigned         rows;
  int unsigned         cols;
  // Raw matrix R, bit row * 8 + column.
  bit           [63:0] raw;
  // Stage 1: the sample and R as it was when the sample arrived.
  kpm_sample_t         stage_sample;
  bit           [63:0] stage_raw;
  kpm_guarded_t        guarded;
  bit                  rect_q;
  bit                  ghost;
  // rectangle_exists(raw), recomputed only when R changes.
  bit                  rect_of_raw;

  function new(int unsigned rows, int unsigned cols);
    this.rows = rows;
    this.cols = cols;
    reset();
  endfunction

  function void reset();
    raw          = '0;
    stage_sample = '0;
    stage_raw    = '0;
    guarded      = '0;
    rect_q       = 1'b0;
    ghost        = 1'b0;
    rect_of_raw  = 1'b0;
  endfunction

  // (row, col) is a corner of a rectangle with at least three corners at 1.
  function bit corner_of_rectangle(bit [63:0] matrix, int unsigned row, int unsigned col);
    for (int row2 = 0; row2 < rows; row2++) begin
      if (row2 == row) continue;
      for (int col2 = 0; col2 < cols; col2++) begin
        int unsigned corners;
        if (col2 == col) continue;
        corners = matrix[kpm_key(row, col)] + matrix[kpm_key(row2, col)] +
          matrix[kpm_key(row, col2)] + matrix[kpm_key(row2, col2)];
        if (corners >= 3) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A rectangle with three corners at 1 exists when two rows have a column
  // with both at 1 and, between them, 1s in at least two columns.
  function bit rectangle_exists(bit [63:0] matrix);
    bit [7:0] row_bits[8];
    for (int row = 0; row < rows; row++) row_bits[row] = matrix[row*8+:8];
    for (int row = 0; row < rows; row++) begin
      for (int row2 = row + 1; row2 < rows; row2++) begin
        if ((row_bits[row] & row_bits[row2]) != 0 && $countones(
            row_bits[row] | row_bits[row2]
          ) >= 2)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every key that is a corner of an existing rectangle.
  function bit [63:0] guarded_keys(bit [63:0] matrix);
    bit [63:0] keys;
    keys = '0;
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < cols; col++) begin
        keys[kpm_key(row, col)] = corner_of_rectangle(matrix, row, col);
      end
    end
    return keys;
  endfunction

  // One cycle: the sequencer's sample and ACTIVE GHOST_EN of this cycle.
  function void step(kpm_sample_t sample, bit ghost_en);
    bit [63:0] replaced;
    bit        rect_now;
    // Stage 2: the verdict on R with the sample's column replaced.
    guarded = '0;
    if (stage_sample.valid) begin
      replaced = stage_raw;
      for (int row = 0; row < rows; row++) begin
        replaced[kpm_key(row, stage_sample.col)] = stage_sample.rows[row];
      end
      guarded.valid = 1'b1;
      guarded.col   = stage_sample.col;
      guarded.rows  = stage_sample.rows;
      for (int row = 0; row < rows; row++) begin
        guarded.guard[row] = ghost_en && corner_of_rectangle(replaced, row, stage_sample.col);
      end
    end
    // Global flag: two registered stages from R.
    ghost        = ghost_en && rect_q;
    rect_now     = rect_of_raw;
    rect_q       = rect_now;
    // Stage 1 and the R update at the end of the sample's cycle.
    stage_sample = sample;
    stage_raw    = raw;
    if (sample.valid) begin
      for (int row = 0; row < rows; row++) begin
        raw[kpm_key(row, sample.col)] = sample.rows[row];
      end
      rect_of_raw = rectangle_exists(raw);
    end
  endfunction
endclass

// ----------------------------------------------------------------- debouncer
class kpm_debounce;
  int unsigned        rows;
  int unsigned        cols;
  bit          [63:0] state;
  int unsigned        counter       [64];
  bit          [ 7:0] pending;
  bit          [ 2:0] pending_col;
  kpm_event_t         event_out;
  bit                 key_down;
  int unsigned        guarded_holds;

  function new(int unsigned rows, int unsigned cols);
    this.rows = rows;
    this.cols = cols;
    reset();
  endfunction

  function void reset();
    state = '0;
    foreach (counter[k]) counter[k] = 0;
    pending       = '0;
    pending_col   = '0;
    event_out     = '0;
    key_down      = 1'b0;
    guarded_holds = 0;
  endfunction

  // One cycle: the guarded sample and ACTIVE DEBOUNCE of this cycle.
  function void step(kpm_guarded_t sample, bit [7:0] debounce);
    int unsigned n;
    bit          down_next;
    down_next = (state != 0);
    if (!sample.valid && pending == 0) begin
      event_out = '0;
      key_down  = down_next;
      return;
    end
    n         = (debounce == 0) ? 1 : debounce;
    event_out = '0;
    if (pending != 0) begin
      for (int row = 0; row < 8; row++) begin
        if (pending[row]) begin
          event_out = '{
            valid: 1'b1,
            press: state[kpm_key(row, pending_col)],
            row: 3'(row),
            col: pending_col
          };
          pending[row] = 1'b0;
          break;
        end
      end
    end
    if (sample.valid) begin
      for (int row = 0; row < rows; row++) begin
        int unsigned key;
        bit          x;
        key = kpm_key(row, sample.col);
        x   = sample.rows[row];
        if (sample.guard[row]) begin
          counter[key] = 0;
          guarded_holds++;
        end else if (x == state[key]) begin
          counter[key] = 0;
        end else if (counter[key] + 1 >= n) begin
          state[key]   = x;
          counter[key] = 0;
          pending[row] = 1'b1;
          pending_col  = sample.col;
        end else begin
          counter[key]++;
        end
      end
    end
    key_down = down_next;
  endfunction

  // The bitmap as KEYS0/KEYS1 and the debouncer's port show it: bit
  // column * 8 + row.
  function bit [63:0] keys_by_column();
    bit [63:0] keys;
    keys = '0;
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 8; col++) keys[col*8+row] = state[kpm_key(row, col)];
    end
    return keys;
  endfunction
endclass

// ---------------------------------------------------------------- event FIFO
class kpm_fifo;
  int unsigned           depth;
  bit              [6:0] entries  [$];
  // The bench's tag of each queued event.
  longint unsigned       stamps   [$];
  bit                    overflow;
  int unsigned           drops;

  function new(int unsigned depth);
    this.depth = depth;
    reset();
  endfunction

  function void reset();
    entries.delete();
    stamps.delete();
    overflow = 1'b0;
    drops    = 0;
  endfunction

  function bit valid();
    return entries.size() != 0;
  endfunction

  function bit [6:0] head();
    return valid() ? entries[0] : 7'h0;
  endfunction

  function int unsigned level();
    return entries.size();
  endfunction

  function bit full();
    return entries.size() == depth;
  endfunction

  function void step(kpm_event_t push, longint unsigned stamp, bit pop, bit flush);
    bit pop_done;
    overflow = 1'b0;
    if (flush) begin
      entries.delete();
      stamps.delete();
      return;
    end
    pop_done = pop && valid();
    if (push.valid) begin
      if (entries.size() < depth || pop_done) begin
        entries.push_back({push.press, push.row, push.col});
        stamps.push_back(stamp);
      end else begin
        overflow = 1'b1;
        drops++;
      end
    end
    if (pop_done) begin
      void'(entries.pop_front());
      void'(stamps.pop_front());
    end
  endfunction
endclass

// ------------------------------------------------------------ register file
class kpm_regs;
  localparam bit [31:0] ID_WORD = 32'h4B50_0100;

  int unsigned        clk_mhz;
  int unsigned        rows;
  int unsigned        cols;
  int unsigned        fifo_depth;
  int unsigned        sync_stages;
  int unsigned        debounce_ms;
  kpm_config_t        reset_config;

  kpm_config_t        cfg;
  bit          [ 2:0] sticky;
  bit          [ 3:0] irq_enable;
  int unsigned        irq_level;
  bit                 ghost_prev;
  bit                 irq;
  bit                 pop_armed;
  bit                 write_refused;
  // APB outputs of this cycle, and whether prdata is defined (a read).
  bit          [31:0] prdata;
  bit                 pready;
  bit                 pslverr;
  bit                 prdata_checked;
  // This cycle's strobes to the FIFO (access phase decode).
  bit                 pop_now;
  bit                 flush_now;
  // Cycles in which a sticky bit was set and cleared at once (for the benches).
  int unsigned        set_clear_races;

  function new(int unsigned clk_mhz, int unsigned rows, int unsigned cols, int unsigned fifo_depth,
               int unsigned sync_stages, int unsigned debounce_ms);
    this.clk_mhz     = clk_mhz;
    this.rows        = rows;
    this.cols        = cols;
    this.fifo_depth  = fifo_depth;
    this.sync_stages = sync_stages;
    this.debounce_ms = debounce_ms;
    reset_config     = default_config(debounce_ms, cols);
    reset();
  endfunction

  static function kpm_config_t default_config(int unsigned debounce_ms, int unsigned cols);
    kpm_config_t value;
    value            = '0;
    value.ghost_en   = 1'b1;
    value.debounce   = 8'((4 * debounce_ms + cols - 1) / cols);
    value.idle_scans = 8'd64;
    value.dwell_us   = 8'd250;
    value.settle_us  = 8'd10;
    return value;
  endfunction

  function void reset();
    cfg             = reset_config;
    sticky          = '0;
    irq_enable      = '0;
    irq_level       = 1;
    ghost_prev      = 1'b0;
    irq             = 1'b0;
    pop_armed       = 1'b0;
    write_refused   = 1'b0;
    prdata          = '0;
    pready          = 1'b0;
    pslverr         = 1'b0;
    prdata_checked  = 1'b1;
    pop_now         = 1'b0;
    flush_now       = 1'b0;
    set_clear_races = 0;
  endfunction

  static function bit [31:0] config_word(kpm_config_t value);
    return {
      8'h0, value.idle_scans, value.debounce, 5'h0, value.idle_en, value.ghost_en, value.enable
    };
  endfunction

  static function bit [31:0] timing_word(kpm_config_t value);
    return {16'h0, value.settle_us, value.dwell_us};
  endfunction

  static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    return merged;
  endfunction

  // DATA: VALID, then PRESS at bit 8, ROW at 6:4, COLUMN at 2:0.
  static function bit [31:0] data_word(bit valid, bit [6:0] word);
    if (!valid) return 32'h0;
    return {1'b1, 22'h0, word[6], 1'b0, word[5:3], 1'b0, word[2:0]};
  endfunction

  static function bit mapped(bit [31:0] offset);
    return (offset <= 32'h008) || (offset >= 32'h010 && offset <= 32'h03C);
  endfunction

  function bit timing_refused(bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] merged;
    merged = merge(timing_word(cfg), wdata, strb);
    return (merged[15:8] == 0) || (merged[15:8] >= merged[7:0]);
  endfunction

  // One cycle: APB inputs and the other units' outputs of this cycle.
  function void step(bit psel, bit penable, bit pwrite, bit [31:0] paddr, bit [31:0] pwdata,
                     bit [3:0] strb, kpm_seq seq, kpm_ghost ghost, kpm_debounce debounce,
                     kpm_fifo fifo);
    bit          [31:0] offset;
    bit                 setup;
    bit                 access;
    bit          [31:0] value;
    bit          [31:0] merged;
    bit          [ 2:0] sticky_set;
    bit          [ 2:0] sticky_clear;
    bit                 level_ge;
    bit          [63:0] keys;
    kpm_config_t        act;
    offset       = paddr & ~32'h3;
    setup        = psel && !penable;
    access       = psel && penable;
    level_ge     = fifo.level() >= irq_level;
    act          = seq.active_view();
    // Strobes of this cycle's access phase.
    pop_now      = access && !pwrite && pop_armed;
    flush_now    = access && pwrite && offset == 32'h020 && strb[0] && pwdata[0];
    sticky_set   = {seq.st_wake, ghost.ghost && !ghost_prev, fifo.overflow};
    sticky_clear = '0;
    // Registered outputs for the next cycle (the access phase).
    value        = '0;
    if (setup && !pwrite)
      case (offset)
        32'h000: value = ID_WORD;
        32'h004: value = {16'(fifo_depth), 16'(clk_mhz)};
        32'h008: value = {10'h0, 6'(debounce_ms), 4'h0, 4'(sync_stages), 4'(cols), 4'(rows)};
        32'h010: value = config_word(cfg);
        32'h014: value = timing_word(cfg);
        32'h018: value = config_word(act);
        32'h01C: value = timing_word(act);
        32'h024:
        value = {
          7'h0,
          9'(fifo.level()),
          5'h0,
          seq.st_col,
          2'h0,
          debounce.key_down,
          ghost.ghost,
          seq.st_idle,
          seq.st_scanning,
          fifo.full(),
          !fifo.valid()
        };
        32'h028: value = {28'h0, level_ge, sticky};
        32'h02C: value = {28'h0, irq_enable};
        32'h030: value = 32'(irq_level);
        32'h034: value = data_word(fifo.valid(), fifo.head());
        32'h038: begin
          keys  = debounce.keys_by_column();
          value = keys[31:0];
        end
        32'h03C: begin
          keys  = debounce.keys_by_column();
          value = keys[63:32];
        end
        default: value = '0;
      endcase
    // irq_o from IRQ_STATUS and IRQ_ENABLE as they are in this cycle, before
    // this cycle's writes.
    irq = |({level_ge, sticky} & irq_enable);
    // Writes and W1C at the end of the access phase.
    if (access && pwrite && mapped(offset)) begin
      case (offset)
        32'h010: begin
          merged         = merge(config_word(cfg), pwdata, strb);
          cfg.enable     = merged[0];
          cfg.ghost_en   = merged[1];
          cfg.idle_en    = merged[2];
          cfg.debounce   = (merged[15:8] == 0) ? 8'd1 : merged[15:8];
          cfg.idle_scans = (merged[23:16] == 0) ? 8'd1 : merged[23:16];
        end
        32'h014: begin
          if (!write_refused) begin
            merged        = merge(timing_word(cfg), pwdata, strb);
            cfg.dwell_us  = merged[7:0];
            cfg.settle_us = merged[15:8];
          end
        end
        32'h028: if (strb[0]) sticky_clear = pwdata[2:0];
        32'h02C: if (strb[0]) irq_enable = pwdata[3:0];
        32'h030: begin
          merged    = merge(32'(irq_level), pwdata, strb);
          irq_level = merged[8:0];
          if (irq_level == 0) irq_level = 1;
          if (irq_level > fifo_depth) irq_level = fifo_depth;
        end
        default: ;
      endcase
    end
    if ((sticky_set & sticky_clear) != 0) set_clear_races++;
    sticky         = sticky_set | (sticky & ~sticky_clear);
    ghost_prev     = ghost.ghost;
    pready         = setup;
    write_refused  = setup && pwrite && offset == 32'h014 && timing_refused(pwdata, strb);
    pslverr        = setup && (!mapped(offset) || write_refused);
    prdata         = (setup && !pwrite && mapped(offset)) ? value : 32'h0;
    prdata_checked = !(setup && pwrite);
    pop_armed      = setup && !pwrite && offset == 32'h034 && fifo.valid();
  endfunction
endclass

// ---------------------------------------------------------------- the block
class kpm_block;
  kpm_seq          seq;
  kpm_ghost        ghost;
  kpm_debounce     debounce;
  kpm_fifo         fifo;
  kpm_regs         regs;
  longint unsigned cycle;
  // Sample cycle of the guarded sample the debouncer is working on, so each
  // event carries the cycle of the sample that completed its debounce; and
  // a tag the bench sets for the event about to be pushed, which the FIFO
  // keeps with it.
  longint unsigned event_sample_cycle;
  longint unsigned pending_sample_cycle;
  longint unsigned event_tag;

  function new(int unsigned clk_mhz, int unsigned rows, int unsigned cols, int unsigned fifo_depth,
               int unsigned sync_stages, int unsigned debounce_ms);
    regs     = new(clk_mhz, rows, cols, fifo_depth, sync_stages, debounce_ms);
    seq      = new(clk_mhz, rows, cols, sync_stages, regs.reset_config);
    ghost    = new(rows, cols);
    debounce = new(rows, cols);
    fifo     = new(fifo_depth);
    reset();
  endfunction

  function void reset();
    regs.reset();
    seq.reset(regs.reset_config);
    ghost.reset();
    debounce.reset();
    fifo.reset();
    event_tag            = 0;
    event_sample_cycle   = 0;
    pending_sample_cycle = 0;
  endfunction

  // One cycle of the whole block. Every unit reads the others' registered
  // outputs of this cycle, so the units step from the back of the pipeline
  // to the front, each reading values the later ones have not yet moved.
  function void step(longint unsigned now, bit psel, bit penable, bit pwrite, bit [31:0] paddr,
                     bit [31:0] pwdata, bit [3:0] strb, bit [7:0] pins);
    kpm_config_t  cfg_now;
    bit           key_down_now;
    kpm_sample_t  sample_now;
    kpm_config_t  active_now;
    kpm_guarded_t guarded_now;
    kpm_event_t   event_now;
    cycle        = now;
    cfg_now      = regs.cfg;
    key_down_now = debounce.key_down;
    sample_now   = seq.sample;
    active_now   = seq.active_view();
    guarded_now  = ghost.guarded;
    event_now    = debounce.event_out;
    regs.step(psel, penable, pwrite, paddr, pwdata, strb, seq, ghost, debounce, fifo);
    fifo.step(event_now, event_tag, regs.pop_now, regs.flush_now);
    if (guarded_now.valid) pending_sample_cycle = now - 3;
    debounce.step(guarded_now, active_now.debounce);
    event_sample_cycle = pending_sample_cycle;
    ghost.step(sample_now, active_now.ghost_en);
    seq.step(cfg_now, pins, key_down_now);
  endfunction
endclass

`endif
