`verilator_config
// Scope of the code coverage of make test COVERAGE=1: the RTL (rtl/) only. dv/run_tests.sh
// passes this file first on every coverage build, unit and top level. The benches, bound
// checkers, reference model and agents under dv/ get no line or branch points: make coverage
// reads only the points of rtl/, and the points of dv/ cost compile and run time for nothing.
coverage_off -file "dv/*"
