`verilator_config
// Configuration of the coverage builds (dv/scripts/run_test.sh passes this file with
// --coverage-line --coverage-user): line and branch points only in the design. The testbench
// (dv/: agents, model, scoreboards, tests, checkers) and the simulator's std package are not
// measured; their cover properties and covergroups are kept (user coverage).
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
