// =============================================================================
// tb_off.vlt : no coverage counters in testbenches and macro models
// =============================================================================
`verilator_config

coverage_off -file "*/dv/tb/*"
coverage_off -file "*/rtl/fakeram7_*"
coverage_off -file "*/rtl/fakeregfile_*"
