// slang runs with every warning enabled and warnings as errors. Every waiver gives its reason.
-Weverything
-Werror

// The file list holds every unit, and a build with a feature disabled leaves that feature's
// modules uninstantiated.
-Wno-unused-def

// Package constants also serve the testbench and the state units that are not built yet.
-Wno-unused-package-parameter
-Wno-unused-package-typedef

// A FIFO flag that a unit has no use for is left open.
-Wno-empty-output-connection

// Interface fields and table-size parameters of the state units, which are not built yet. slang
// has no per-file waiver, so Verilator's scoped waivers keep these two checks for everything else.
-Wno-unused-but-set-variable
-Wno-unused-parameter
