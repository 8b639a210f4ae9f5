// Simulation loop of the top-level testbench: marks each rising edge of pclk
// from C++ with one model evaluation (a timed clock process costs a coroutine
// resume per edge, a clock input two evaluations per cycle), runs the model's
// own timed events in between, stops on $finish or on the cycle watchdog, and
// prints the simulation rate.
// Exit code 0 only for a run that reached $finish with no error and the
// bench's verdict clear. The run's files go beside the build's test folder
// (<BUILD>/tests/ps2_host/top, the binary is <BUILD>/tests/ps2_host/top/obj/sim),
// passed to the bench as +out_dir.
#include "Vtb_ps2_host.h"
#include "verilated.h"

#include <chrono>
#include <cstdint>
#include <ctime>
#include <cstdio>
#include <memory>
#include <string>

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  std::string out_dir{argc > 0 ? argv[0] : ""};
  for (int level = 0; level < 2; ++level) {
    const std::string::size_type slash = out_dir.find_last_of('/');
    out_dir = (slash == std::string::npos) ? std::string{"."} : out_dir.substr(0, slash);
  }
  const std::string out_dir_arg = "+out_dir=" + out_dir;
  const char* extra_args[] = {out_dir_arg.c_str()};
  context->commandArgsAdd(1, extra_args);
  const std::unique_ptr<Vtb_ps2_host> top{new Vtb_ps2_host{context.get(), ""}};

  // Time 0: initial blocks run; the bench publishes its clock period and its
  // cycle limit (the same constants its own watchdog uses).
  const auto start_time = std::chrono::steady_clock::now();
  const std::clock_t start_cpu = std::clock();
  top->cycle_toggle = 0;
  top->eval();
  const uint64_t cycle_ps = top->cycle_ps;
  const uint64_t half_ps = cycle_ps / 2;
  if (cycle_ps < 2 || (cycle_ps % 2) != 0) {
    std::printf("TEST FAILED: main: bad clock period %llu ps from the bench\n",
                static_cast<unsigned long long>(cycle_ps));
    return 1;
  }

  // The bench's watchdog ends the run with TEST FAILED and $fatal at its
  // limit; this one only catches a bench whose own watchdog did not fire.
  const uint64_t backstop_margin_cycles = 1000;
  const uint64_t watchdog_cycles = top->watchdog_cycles;
  const uint64_t backstop_ps = (watchdog_cycles + backstop_margin_cycles) * cycle_ps;
  if (watchdog_cycles == 0) {
    std::printf("TEST FAILED: main: the bench set no cycle watchdog\n");
    return 1;
  }
  // Rising edges half a period after time 0 and every period from there.
  uint64_t next_edge_ps = half_ps;
  uint64_t cycles = 0;
  while (!context->gotFinish()) {
    uint64_t next_ps = next_edge_ps;
    if (top->eventsPending() && top->nextTimeSlot() < next_ps) next_ps = top->nextTimeSlot();
    context->time(next_ps);
    if (next_ps == next_edge_ps) {
      top->cycle_toggle = !top->cycle_toggle;
      next_edge_ps += cycle_ps;
      ++cycles;
    }
    top->eval();
    if (next_ps > backstop_ps) {
      std::printf("TEST FAILED: main: %llu cycles without $finish (bench watchdog %llu)\n",
                  static_cast<unsigned long long>(next_ps / cycle_ps),
                  static_cast<unsigned long long>(watchdog_cycles));
      top->final();
      return 1;
    }
  }
  top->final();
  // Wall time, and the process's CPU time beside it (on a shared machine the
  // two differ by the time the run waited for a core).
  const double seconds =
    std::chrono::duration<double>(std::chrono::steady_clock::now() - start_time).count();
  const double cpu_seconds = static_cast<double>(std::clock() - start_cpu) / CLOCKS_PER_SEC;
  std::printf("FIGURE sim_rate_mcycles_per_s=%.3f cycles=%llu seconds=%.2f cpu_seconds=%.2f\n",
              seconds > 0.0 ? 1e-6 * static_cast<double>(cycles) / seconds : 0.0,
              static_cast<unsigned long long>(cycles), seconds, cpu_seconds);
  context->statsPrintSummary();
  // $stop, $fatal and failed assertions count as errors (Verilator's own
  // fatal path exits with 1 before this point).
  if (context->gotError() || context->errorCount() != 0) {
    std::printf("TEST FAILED: main: simulation reported %d errors\n", context->errorCount());
    return 1;
  }
  if (top->run_failed) {
    std::printf("TEST FAILED: main: the bench's verdict is failed\n");
    return 1;
  }
  return 0;
}
