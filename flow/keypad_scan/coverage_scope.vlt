`verilator_config
// Coverage builds: only the design and the bound cover modules are
// instrumented; the benches and the checkers are not measured, and leaving
// them out keeps the instrumented builds small.
coverage_off -file "tests/*"
coverage_off -file "*_checker.sv"
