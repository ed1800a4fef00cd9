`verilator_config
// The cover modules are small and bound together, so they share one file.
lint_off -rule DECLFILENAME -file "*dv/coverage/tbr_cover.sv"
// Records are bound whole and only the fields a cover point needs are read.
// The second-carrier cover points do not exist in the small build.
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/tbr_cover.sv"
