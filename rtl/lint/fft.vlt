`verilator_config
// the engine's package is read by tops that do not instantiate the engine
lint_off -rule UNUSEDPARAM -file "*/rtl/fft/hwk_fft_pkg.sv"
