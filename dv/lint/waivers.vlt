`verilator_config
// Lint waivers for both builds, one per line with its reason. Verilator takes
// lint_off lines, and a slang waiver is a line "// slang -Wno-<name> <reason>".
