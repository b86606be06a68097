`verilator_config
// Testbench code carries no line coverage points; the report counts rtl/ only
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
