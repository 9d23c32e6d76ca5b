`verilator_config
// the package holds constants and types for every unit; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ltm/tcn_ltm_pkg.sv"
// the reconstruction package serves every reconstruction submodule; each uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ltm/tcn_ltm_recon_pkg.sv"
