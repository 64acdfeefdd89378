`verilator_config

// Lint waivers. Each waiver states its reason.

// The shared package defines every width, encoding and interface of the block; any one
// configuration or unit uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/common/acg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/acg_pkg.sv"

// Concurrent assertions use 'disable iff (!rst_ni)', which reads the asynchronous reset as a
// data signal in the checker only; the flops themselves use the reset asynchronously.
lint_off -rule SYNCASYNCNET

// The clock-gate enable register drives no gate until power control is built
// (doc/known_issues.rst).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/acg_top.sv" -match "*'cg_en'*"
// Output of a built unit whose consumer is not built yet: the scheduler's parked status
// (power controller).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/acg_top.sv" -match "*'sched_parked'*"
