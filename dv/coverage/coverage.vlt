`verilator_config
// Coverage builds count the RTL only, so the testbenches, models and macro
// models get no line or branch points, which shortens the build by about a
// third. Cover properties are kept.
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"
