`verilator_config
// units measured by their own benches; with them instrumented gcc had not finished the top-level
// benches' coverage set-up function after 50 CPU-minutes
coverage_off -file "rtl/fft/*"
coverage_off -file "rtl/corr/*"
coverage_off -file "rtl/acq/*"
coverage_off -file "rtl/be/*"
coverage_off -file "rtl/lock/*"
coverage_off -file "rtl/disc/*"
coverage_off -file "rtl/loop/*"
coverage_off -file "rtl/common/*"
