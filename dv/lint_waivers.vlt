`verilator_config
// Waivers, each with its reason
// The register block grants every APB protection level, so pprot is not looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_csr.sv" -match "*'pprot'*"
// No ECN marking is made yet, so admission does not look at the ECN-capable flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_admission.sv" -match "*'enq_ect'*"
