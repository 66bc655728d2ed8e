`verilator_config

// Count the design only
// The testbenches, the model and the tests get no coverage points, which would only slow the runs.
// The cover modules lose their line points and keep their cover properties and covergroups.
coverage_off -file "*tb/*"
coverage_off -file "*tests/*"
coverage_off -file "*model/*"
coverage_off -file "*unit/*"
coverage_off -file "*cover/*"
