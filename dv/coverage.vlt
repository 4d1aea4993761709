`verilator_config

// Line coverage of the design only. The testbench, the bus models, the
// checkers and the macro models are not measured, which keeps the image
// smaller and faster. Cover points are not affected.
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/macros/*"
