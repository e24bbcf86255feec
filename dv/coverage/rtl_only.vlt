`verilator_config
// Line and branch coverage (make test COV=1) of the RTL only: the testbenches, the reference
// model, the environment and the tests are not instrumented, so their code adds no coverage
// point to the build (covergroups and cover properties are not affected). The later of two
// matching lines wins: a top-level bench names the RTL as dv/tb/top/../../../rtl/..., which
// the first line matches too.
coverage_off -file "*dv/*"
coverage_on -file "*rtl/*"
