`verilator_config
// Waivers, one reason each
