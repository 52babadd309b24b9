`verilator_config
// The bench and the macro models are not measured
coverage_off -file "dv/*"
