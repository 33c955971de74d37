`verilator_config
// Verilator control file of the test builds (dv/run_test.sh passes it to every build).
