// Unit test of uart_baud_detect's idle arming, cycle by cycle, at CLK_MHZ 1
// (a microsecond tick every cycle, so the arming cycle is known exactly): a
// fall in the arming cycle is the sync character's start edge; a fall one
// cycle earlier is not, and the detector arms AB_IDLE_US cycles after the
// line is high again.
module tb_baud_detect_arming;
  import uart_pkg::*;
  timeunit 1ps; timeprecision 1ps;

  localparam longint unsigned CYCLE_PS = 2500;
  localparam int unsigned BIT_CYCLES = 64;
  localparam longint unsigned WATCHDOG_CYCLES = 100_000;
  // Cycles from the command's cycle A to the arming cycle: the counter holds
  // AB_IDLE_US in A + 1 and reads 0 AB_IDLE_US ticks later.
  localparam longint unsigned ARM_AFTER_COMMAND = longint'(AB_IDLE_US) + 1;
  // From the first high cycle after a low to the arming cycle.
  localparam longint unsigned ARM_AFTER_HIGH = longint'(AB_IDLE_US);

  logic            pclk = 1'b0;
  logic            presetn = 1'b0;
  logic            line_level = 1'b1;
  logic            ab_start = 1'b0;
  logic            ab_stop = 1'b0;
  ab_mode_e        ab_mode = AB_SYNC_55;
  ab_result_t      result;
  logic            busy;
  logic            rx_hold;
  rx_resume_t      rx_resume;
  logic            baud_restart;
  // Index of the cycle whose drive point (falling edge) was reached last.
  longint unsigned cycle = 0;
  int unsigned     checks = 0;
  int unsigned     errors = 0;

  always #(CYCLE_PS / 2) pclk = !pclk;

  uart_baud_detect #(
    .CLK_MHZ(1)
  ) u_dut (
    .pclk           (pclk),
    .presetn        (presetn),
    .line_ab_level  (line_level),
    .regs_ab_start  (ab_start),
    .regs_ab_stop   (ab_stop),
    .regs_ab_mode   (ab_mode),
    .regs_ab_restart(1'b0),
    .ab_regs_result (result),
    .ab_regs_busy   (busy),
    .ab_rx_hold     (rx_hold),
    .ab_rx_resume   (rx_resume),
    .ab_baud_restart(baud_restart)
  );

  // Every result and resume strobe and every AB_BUSY fall, with its cycle,
  // for the checks below.
  longint unsigned result_cycles    [$];
  ab_result_t      results          [$];
  longint unsigned resume_cycles    [$];
  rx_resume_t      resumes          [$];
  bit              restarts         [$];
  longint unsigned idle_cycles      [$];
  logic            busy_prev = 1'b0;

  task automatic next_cycle();
    @(negedge pclk);
    cycle++;
    if (result.valid) begin
      result_cycles.push_back(cycle);
      results.push_back(result);
    end
    if (rx_resume.valid || baud_restart) begin
      resume_cycles.push_back(cycle);
      resumes.push_back(rx_resume);
      restarts.push_back(baud_restart);
    end
    if (busy_prev && !busy) idle_cycles.push_back(cycle);
    busy_prev = busy;
  endtask

  task automatic wait_until(longint unsigned target);
    while (cycle < target) next_cycle();
  endtask

  function automatic void check(bit ok, string what, longint expected, longint actual);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s: expected %0d, got %0d (cycle %0d)", what, expected, actual, cycle);
    end
  endfunction

  // The frame levels of a character, 8N1, d0 first.
  function automatic void frame_levels(bit [7:0] data, output bit levels[10]);
    levels[0] = 1'b0;
    for (int k = 0; k < 8; k++) levels[1+k] = data[k];
    levels[9] = 1'b1;
  endfunction

  // Sends a character whose start edge falls in cycle first; returns in the
  // stop bit's first cycle.
  task automatic send_char(bit [7:0] data, longint unsigned first);
    bit levels[10];
    frame_levels(data, levels);
    wait_until(first);
    for (int index = 0; index < 10; index++) begin
      line_level = levels[index];
      repeat (BIT_CYCLES) begin
        if (index == 9) break;
        next_cycle();
      end
    end
  endtask

  // The command strobe in cycle A; returns A.
  task automatic command(output longint unsigned command_cycle);
    next_cycle();
    command_cycle = cycle;
    ab_start      = 1'b1;
    next_cycle();
    ab_start = 1'b0;
  endtask

  // One success expected since the command, in cycle deciding + 4, with
  // DIV the rounded bit time and the resume strobe in deciding + 5.
  task automatic expect_success(string what, longint unsigned deciding, bit [POS_W-1:0] resume_pos);
    wait_until(deciding + 5);
    check(result_cycles.size() == 1, {what, ": result strobes"}, 1, result_cycles.size());
    if (result_cycles.size() == 1) begin
      check(result_cycles[0] == deciding + 4, {what, ": result cycle"}, deciding + 4,
            result_cycles[0]);
      check(results[0].success, {what, ": success"}, 1, results[0].success);
      check(results[0].divisor == DIV_W'(BIT_CYCLES), {what, ": DIV"}, BIT_CYCLES,
            results[0].divisor);
    end
    check(resume_cycles.size() == 1 && resume_cycles[0] == deciding + 5, {
          what, ": resume and generator restart in e + 5"}, deciding + 5,
          (resume_cycles.size() != 0) ? resume_cycles[0] : 0);
    if (resume_cycles.size() == 1) begin
      check(resumes[0].valid && restarts[0], {what, ": resume with the generator restart"}, 1,
            resumes[0].valid && restarts[0]);
      check(resumes[0].pos == resume_pos, {what, ": resume position"}, resume_pos, resumes[0].pos);
    end
    check(idle_cycles.size() == 1 && idle_cycles[0] == deciding + 5, {what, ": AB_BUSY 0 from e + 5"
          }, deciding + 5, (idle_cycles.size() != 0) ? idle_cycles[0] : 0);
    resume_cycles.delete();
    resumes.delete();
    restarts.delete();
    idle_cycles.delete();
    result_cycles.delete();
    results.delete();
  endtask

  initial begin
    longint unsigned command_cycle;
    longint unsigned first_fall;
    longint unsigned high_again;
    repeat (4) next_cycle();
    presetn = 1'b1;
    repeat (4) next_cycle();

    // SYNC_55, the start edge in the arming cycle: falls 2 bits apart, the
    // fifth (deciding) one 8 bits after the start edge.
    ab_mode = AB_SYNC_55;
    command(command_cycle);
    first_fall = command_cycle + ARM_AFTER_COMMAND;
    send_char(8'h55, first_fall);
    expect_success("SYNC_55 start edge in the arming cycle", first_fall + 8 * BIT_CYCLES,
                   AB_RESUME_SYNC_55);

    // SYNC_55, the fall one cycle before arming: the low reloads the counter,
    // the character passes unmeasured, and the detector arms AB_IDLE_US after
    // the stop bit's rise, where a second sync character is measured.
    repeat (50) next_cycle();
    command(command_cycle);
    first_fall = command_cycle + ARM_AFTER_COMMAND - 1;
    send_char(8'h55, first_fall);
    high_again = first_fall + 9 * BIT_CYCLES;
    check(busy, "fall before arming: AB_BUSY after the character", 1, busy);
    send_char(8'h55, high_again + ARM_AFTER_HIGH);
    expect_success("SYNC_55 after a fall one cycle before arming",
                   high_again + ARM_AFTER_HIGH + 8 * BIT_CYCLES, AB_RESUME_SYNC_55);

    // START_BIT_PAIR ('A'): the start edge in the arming cycle, the
    // deciding fall 2 bits later; then one cycle early.
    repeat (50) next_cycle();
    ab_mode = AB_START_BIT_PAIR;
    command(command_cycle);
    first_fall = command_cycle + ARM_AFTER_COMMAND;
    send_char(8'h41, first_fall);
    expect_success("START_BIT_PAIR start edge in the arming cycle", first_fall + 2 * BIT_CYCLES,
                   AB_RESUME_PAIR);
    repeat (50) next_cycle();
    command(command_cycle);
    first_fall = command_cycle + ARM_AFTER_COMMAND - 1;
    send_char(8'h41, first_fall);
    high_again = first_fall + 9 * BIT_CYCLES;
    send_char(8'h61, high_again + ARM_AFTER_HIGH);
    expect_success("START_BIT_PAIR after a fall one cycle before arming",
                   high_again + ARM_AFTER_HIGH + 2 * BIT_CYCLES, AB_RESUME_PAIR);

    if (errors == 0) begin
      $display("TEST PASSED: baud_detect_arming, %0d checks", checks);
    end else begin
      $display("TEST FAILED: baud_detect_arming, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(CYCLE_PS * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog: cycle limit %0d reached", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
