`verilator_config

// The package holds constants of every unit, and one unit's build leaves the others' unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Concurrent assertions name rst_ni in their disable condition, which is not a synchronous use
lint_off -rule SYNCASYNCNET

// Outputs of shared blocks that a user does not need are left open by name
lint_off -rule PINCONNECTEMPTY
