`verilator_config
// Code coverage of rtl/ only, never of the testbenches or the CUT model

coverage_off -file "*dv/*"
