// Waivers for slang, one option per line with its reason above it

// The macro models of every shape are read into every build, and a build
// instantiates only the shapes its RAM sizes pick.
-Wno-unused-def

// The shared localparams are included into every unit and each unit uses only
// some of them.
--suppress-warnings ../rtl/kl_params.vh

// Field selects such as prof_z[slot*`KL_Z_W +: `KL_Z_W] multiply a small
// unsigned index by an integer width, which is the intended arithmetic.
-Wno-arith-op-mismatch

// kl_gf.vh gives every including module both GF functions, and most units
// call only one of them.
--suppress-warnings ../rtl/common/kl_gf.vh

// The quiescing checkers bound into the clock gates, RAM wrappers and lanes
// read the flag of the top-level checker by an upward name.
-Wno-upward-name
