`verilator_config
// Waivers for the whole design, each with its reason
