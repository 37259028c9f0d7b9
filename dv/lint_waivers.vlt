`verilator_config
// Waivers, each with its reason
// The register block grants every APB protection level, so pprot is not looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_csr.sv" -match "*'pprot'*"
