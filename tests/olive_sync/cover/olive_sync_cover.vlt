`verilator_config
// Coverage measures the RTL: the benches, models and the reference model carry no points
coverage_off -file "tests/olive_sync/unit/*"
coverage_off -file "tests/olive_sync/top/*"
coverage_off -file "tests/olive_sync/common/*"
