// ps2_host shared definitions: the packed structs that pass between units,
// the state and field encodings, and the register map offsets.
package ps2_host_pkg;

  // ---------------------------------------------------------------- event word
  // Cause of an error event; meaningful only when the event's error bit is 1.
  typedef enum logic [1:0] {
    CAUSE_PARITY  = 2'd0,
    CAUSE_STOP    = 2'd1,
    CAUSE_TIMEOUT = 2'd2,
    CAUSE_START   = 2'd3
  } ps2_cause_e;

  // The 13-bit word queued for software: {error, cause, break, extended, code}.
  typedef struct packed {
    logic       error;
    ps2_cause_e cause;
    logic       brk;
    logic       extended;
    logic [7:0] code;
  } ps2_event_t;

  localparam int unsigned EVENT_WIDTH = $bits(ps2_event_t);

  // An event with its one-cycle valid strobe (parser to FIFO and registers).
  typedef struct packed {
    logic       valid;
    ps2_event_t word;
  } event_strobe_t;

  // ------------------------------------------------------------- configuration
  typedef enum logic [1:0] {
    PARITY_ODD    = 2'd0,
    PARITY_EVEN   = 2'd1,
    PARITY_IGNORE = 2'd2,
    PARITY_RSVD   = 2'd3
  } parity_sense_e;

  // One configuration set; the register file holds a shadow and an active copy.
  typedef struct packed {
    logic [15:0]   timeout_us;
    logic [7:0]    glitch_len;
    logic          raw_mode;
    logic          suppress;
    parity_sense_e parity;
    logic          enable;
  } ps2_config_t;

  // Receive flow control, the second half of the configuration: shadow and
  // active copies, swapped together with ps2_config_t. The level is 9 bits
  // wide, FIFO levels 0 .. 256.
  localparam int unsigned FLOW_LEVEL_WIDTH = 9;

  typedef struct packed {
    logic [FLOW_LEVEL_WIDTH-1:0] level;
    logic                        enable;
  } flow_config_t;

  // ------------------------------------------------------ front end to the rest
  typedef struct packed {
    logic us_tick;
    logic clk_level;
    logic data_level;
    logic clk_fall;
    logic clk_rise;
  } line_status_t;

  // Open-drain drive request: 1 pulls the line low.
  typedef struct packed {
    logic clk_low;
    logic data_low;
  } line_req_t;

  // Both lines released; the RTL builds its requests field by field, the
  // checkers and benches compare against this.
  localparam line_req_t LINE_REQ_IDLE = '{clk_low: 1'b0, data_low: 1'b0};

  // ------------------------------------------------------- receiver to parser
  typedef struct packed {
    logic       valid;
    logic       error;
    ps2_cause_e cause;
    logic [7:0] data;
  } rx_byte_t;

  typedef enum logic [2:0] {
    RX_OFF        = 3'd0,
    RX_WAIT_QUIET = 3'd1,
    RX_WAIT_HIGH  = 3'd2,
    RX_IDLE       = 3'd3,
    RX_FRAME      = 3'd4,
    RX_HELD       = 3'd5
  } rx_state_e;

  // ------------------------------------- commit controller (line sequencer)
  // The commit controller owns the line: it serves COMMIT and TRANSMIT jobs
  // one at a time, in the order they were requested, and FLOW jobs started
  // by the FIFO level; the three FLOW_ states keep the clock held.
  typedef enum logic [3:0] {
    SEQ_IDLE          = 4'd0,
    SEQ_WAIT_BOUNDARY = 4'd1,
    SEQ_INHIBIT       = 4'd2,
    SEQ_SWAP          = 4'd3,
    SEQ_RELEASE       = 4'd4,
    SEQ_TX_START      = 4'd5,
    SEQ_TX_RUN        = 4'd6,
    SEQ_FLOW_HOLD     = 4'd7,
    SEQ_FLOW_SWAP     = 4'd8,
    SEQ_FLOW_DONE     = 4'd9
  } seq_state_e;

  typedef enum logic [1:0] {
    JOB_COMMIT   = 2'd0,
    JOB_TRANSMIT = 2'd1,
    JOB_FLOW     = 2'd2
  } seq_job_e;

  // ------------------------------------------------------- frame transmitter
  // Accepted TX_DATA write: loads the transmitter's holding register.
  typedef struct packed {
    logic       valid;
    logic [7:0] data;
  } tx_request_t;

  typedef enum logic [2:0] {
    TX_IDLE       = 3'd0,
    TX_RTS        = 3'd1,
    TX_WAIT_CLOCK = 3'd2,
    TX_BITS       = 3'd3,
    TX_ACK        = 3'd4,
    TX_WAIT_IDLE  = 3'd5
  } tx_state_e;

  // Cause of a transmit error, as STATUS.TX_CAUSE shows it.
  typedef enum logic [1:0] {
    TX_ERR_NONE     = 2'd0,
    TX_ERR_NO_CLOCK = 2'd1,
    TX_ERR_TIMEOUT  = 2'd2,
    TX_ERR_NACK     = 2'd3
  } tx_error_e;

  // done and error are one-cycle strobes; cause is valid with error.
  typedef struct packed {
    logic      busy;
    logic      done;
    logic      error;
    tx_error_e cause;
  } tx_status_t;

  // ---------------------------------------------------------------- timing
  // Clock-high time that counts as a frame boundary (commit) and the quiet
  // counter's load: above the 50 us longest in-frame high phase, below the
  // 110 us the reference device leaves between bytes.
  localparam int unsigned LINE_QUIET_US = 70;

  // Clock-high time after which the receiver re-arms after reset or a STOP,
  // START or TIMEOUT error: above the 50 us longest in-frame high phase, so
  // a mid-frame edge is never taken for a start bit, and below the 55 us
  // after the stop bit's rising edge at which a legal device's next start
  // edge can fall, so the frames right behind an error are not lost.
  localparam int unsigned REARM_QUIET_US = 52;

  // Post-stop guard: a forced hold waits until the clock has been high
  // POST_STOP_US after a stop edge, so the device has retested the clock
  // and will not resend a byte already taken; GUARD_MAX_US after the stop
  // edge ends the guard if the clock stays low.
  localparam int unsigned POST_STOP_US = 50;
  localparam int unsigned GUARD_MAX_US = 120;

  // Smallest storable timeout: with the forced hold due on the W-th tick,
  // W = T - GUARD_MAX_US - 2 >= 1, a commit releases by
  // (T - 1 + INHIBIT_US) x CLK_MHZ + 2 cycles, inside (T + INHIBIT_US) x CLK_MHZ
  // for every CLK_MHZ >= 2 only from T = GUARD_MAX_US + 3 on.
  localparam int unsigned TIMEOUT_MIN_US = GUARD_MAX_US + 3;

  // ------------------------------------------------------------- register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM0 = 12'h004;
  localparam logic [11:0] REG_PARAM1 = 12'h008;
  localparam logic [11:0] REG_CONFIG = 12'h010;
  localparam logic [11:0] REG_ACTIVE = 12'h014;
  localparam logic [11:0] REG_CMD = 12'h018;
  localparam logic [11:0] REG_STATUS = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_IRQ_LEVEL = 12'h028;
  localparam logic [11:0] REG_DATA = 12'h02C;
  localparam logic [11:0] REG_TX_DATA = 12'h030;
  localparam logic [11:0] REG_FLOW_CONFIG = 12'h034;
  localparam logic [11:0] REG_FLOW_ACTIVE = 12'h038;

  localparam logic [31:0] ID_VALUE = 32'h5032_0100;

  // IRQ_STATUS / IRQ_ENABLE bit positions.
  localparam int unsigned IRQ_OVERFLOW = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_COMMIT_DONE = 2;
  localparam int unsigned IRQ_TX_DONE = 3;
  localparam int unsigned IRQ_TX_ERROR = 4;
  localparam int unsigned IRQ_FIFO_LEVEL = 5;
  localparam int unsigned IRQ_COUNT = 6;

endpackage
