`verilator_config
// Waivers for Verilator -Wall, each with its reason
