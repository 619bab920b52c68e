`verilator_config
// benches, models and the environment are not measured, and their statements would swell the
// generated test coroutines that gcc already takes minutes on
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/env/*"
