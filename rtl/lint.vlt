`verilator_config
// ============================================================================
// lint.vlt : lint waivers of the shipped RTL with their reasons
// ============================================================================

// Packages hold constants for every unit and the proofs; each build uses a part
lint_off -rule UNUSEDPARAM -file "*rtl/nsn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/nsn_tap_pkg.sv"

// The register bank refuses an APB start from its own busy flag, so the key-on
// manager's refusal pulse is only observed by its unit testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/nsn_top.sv" -match "*start_refused*"

// The key-on manager acts on the compare of the two save-buffer CRCs, so
// the CRC values are only observed by the save buffer's unit testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/nsn_top.sv" -match "*crc_wr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/nsn_top.sv" -match "*crc_rd*"
