`verilator_config
// Testbenches and checkers are not counted
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*dv/die/*"
