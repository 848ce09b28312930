`verilator_config
// Lint waivers for the shipped builds, each with its reason
