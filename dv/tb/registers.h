#pragma once

// The register header gives the full-size organization, while the build
// names the size it was made for in macros of the same names. The build's
// values are kept, so the header's derived names follow the size built.
#pragma push_macro("BC_NUM_CORES")
#pragma push_macro("BC_FILES_PER_CORE")
#pragma push_macro("BC_NUM_IDS")
#pragma push_macro("BC_NUM_WIRED")
#pragma push_macro("BC_NUM_CORE_SETS")
#undef BC_NUM_CORES
#undef BC_FILES_PER_CORE
#undef BC_NUM_IDS
#undef BC_NUM_WIRED
#undef BC_NUM_CORE_SETS
#include "bc_regs.h"
#undef BC_NUM_CORES
#undef BC_FILES_PER_CORE
#undef BC_NUM_IDS
#undef BC_NUM_WIRED
#undef BC_NUM_CORE_SETS
#pragma pop_macro("BC_NUM_CORES")
#pragma pop_macro("BC_FILES_PER_CORE")
#pragma pop_macro("BC_NUM_IDS")
#pragma pop_macro("BC_NUM_WIRED")
#pragma pop_macro("BC_NUM_CORE_SETS")
