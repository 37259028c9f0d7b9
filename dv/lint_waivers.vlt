`verilator_config
// Waivers, each with its reason
// The register block grants every APB protection level, so pprot is not looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_csr.sv" -match "*'pprot'*"
// The package holds the sizes and helpers of both the one-lane and the two-lane build, and
// each build uses only its own
lint_off -rule UNUSEDPARAM -file "*rtl/ltm_pkg.sv"
// Lane and half follow from the low port bit alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_pkg.sv" -match "*'port'*"
