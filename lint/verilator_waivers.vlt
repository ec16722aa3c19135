// =============================================================================
// lint/verilator_waivers.vlt : Verilator lint waivers for the RTL
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Shared include files
// -----------------------------------------------------------------------------
// The localparam headers are included whole inside every module, so most of
// their names are unused in any one module. The waiver goes through -match
// because a plain file waiver is lost on the second inclusion of a file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// -----------------------------------------------------------------------------
// Ports and nets with no reader by design
// -----------------------------------------------------------------------------
// PPROT is accepted for APB4 compliance and ignored, as the interface specifies.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bvr_regs.v" -match "*'bvr_pprot_i'*"

// These top-level nets have no reader in the RTL. They are kept for the bound
// checkers, the compensator reference model and the tests.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bvr_top.v" -match "*'bvr_comp_duty_vld'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bvr_top.v" -match "*'bvr_dpwm_cnt'*"
