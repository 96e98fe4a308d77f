// slang runs with every warning enabled and warnings as errors. Every waiver gives its reason.
-Weverything
-Werror

// Some package constants serve only the testbench or the checkers, a few only name figures of
// the specification, and the cancel constants go unread in the build without mass cancel.
-Wno-unused-package-parameter

// An output that a unit has no use for is left open (FIFO flags and counts, the outputs of a
// book lookup that only the other operation kind needs, multiplier tags and saturation flags,
// the tag compare of a state store and the walker port of a previous-link table).
-Wno-empty-output-connection

// Interface fields that no unit of this build reads (see the scoped waivers of the Verilator
// configuration). slang has no per-file waiver, so Verilator keeps this check for everything else.
-Wno-unused-but-set-variable
