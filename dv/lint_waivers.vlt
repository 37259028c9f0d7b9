`verilator_config
// Waivers, each with its reason
// The register block grants every APB protection level, so pprot is not looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_csr.sv" -match "*'pprot'*"
// The threshold, scheduler settings, PFC and aging interfaces are connected ahead of the
// units that read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_thresh_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_sched_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_pfc_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_age_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_aging.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ltm_pfc_gen.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_cfg_if.sv" -match "*'age_event'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifc/ltm_cfg_if.sv" -match "*'pfc_xoff'*"
lint_off -rule UNUSEDPARAM -file "*rtl/ltm_pkg.sv"
