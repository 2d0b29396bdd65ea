`verilator_config
// Outputs that a user does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY
