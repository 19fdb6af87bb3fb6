// ============================================================================
// cist_cov.vlt : coverage scope and lint waivers of the cover points
// ============================================================================

`verilator_config

// Testbench, checker and macro model code is not measured, and leaving it
// uninstrumented shortens each build by about a fifth.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/chk/*"
coverage_off -file "dv/ref/*"
coverage_off -file "dv/macros/*"

// One file holds the cover modules of every unit with their bind statements.
lint_off -rule DECLFILENAME -file "*dv/cov/cist_cover.sv"

// Each covergroup is expanded into a class whose option members and bin
// counting helpers are left unused when nothing reads the coverage at run time.
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'__Vint'"
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'option'"
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'type_option'"
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'covered_bins'"
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'total_bins'"
lint_off -rule UNUSEDSIGNAL -file "*dv/cov/cist_cover.sv" -match "*'name'"

// The expansion also declares each sample argument as a class member, which
// the argument then hides.
lint_off -rule VARHIDDEN -file "*dv/cov/cist_cover.sv" -match "*'*_value'"
