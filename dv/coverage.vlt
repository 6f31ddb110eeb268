`verilator_config
// line and toggle coverage is measured on rtl/ only
coverage_off -file "*/dv/*"
