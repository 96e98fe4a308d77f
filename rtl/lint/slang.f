// slang runs with every warning enabled and warnings as errors. Every waiver gives its reason.
-Weverything
-Werror

// The file list holds every unit, and a build with a feature disabled leaves that feature's
// modules uninstantiated.
-Wno-unused-def

// Package constants also serve the testbench and the units that are not built yet.
-Wno-unused-package-parameter
-Wno-unused-package-typedef

// A FIFO flag that a unit has no use for is left open.
-Wno-empty-output-connection

// Interface fields that no unit of this build reads (see the scoped waivers of the Verilator
// configuration). slang has no per-file waiver, so Verilator keeps this check for everything else.
-Wno-unused-but-set-variable
