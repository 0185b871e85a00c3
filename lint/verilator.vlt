`verilator_config

// Design waivers sit beside the code they cover, in lint_off/lint_on pairs
// with their reason. Only waivers that cannot go into the source are here.
