`verilator_config
// the package holds constants and types for every unit; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tcn_pkg.sv"
// descriptor and job structs are broadcast whole; each unit reads only its fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "*jc_*_job*"
// the platform cell and macro models are read only to resolve names
lint_off -file "*/platforms/asap7/*"
// port-only declarations of the platform macros have no body by design
lint_off -file "*syn/asap7_blackboxes.v"
