`verilator_config

// The floating-point primitives and the array lanes are counted in their own unit testbenches
// (fp_*, datapath). Counting them in the engine build as well made every top-level case about
// three times slower, since they hold most of the model's code that runs in every cycle.
coverage_off -file "*rtl/fp/*"
coverage_off -file "*rtl/core/yr_adder_tree.sv"
coverage_off -file "*rtl/core/yr_qk_array_lane.sv"
coverage_off -file "*rtl/core/yr_pv_array_lane.sv"

// Leave out the packages and the macro models. A case's coverage file holds no point of a
// package and the report skips the macro models, yet the package functions inlined into every
// lane kept their counters, which made sched_fairness about 1.35 times slower.
coverage_off -file "*rtl/pkg/*"
coverage_off -file "*rtl/common/yr_ram_pkg.sv"
coverage_off -file "*rtl/macros/*"
