// Coverage points of the coverage builds

`verilator_config

// Count no line or branch of the testbenches, checkers and RAM simulation models, which the
// figures leave out anyway. The checkers' cover groups and cover properties stay, because this
// pragma leaves user coverage on.
coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*"
coverage_off -file "rtl/lib/sp_ram_*"
coverage_off -file "*build/*"
