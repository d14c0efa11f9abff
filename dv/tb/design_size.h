#pragma once

#include "bc_model.h"

namespace bc {

// The size comes from the build, which passes the RTL parameters of the
// design to the compiler as BC_<parameter> defines.
#if !defined(BC_NUM_CORES) || !defined(BC_FILES_PER_CORE) || !defined(BC_NUM_IDS) || \
    !defined(BC_NUM_BANKS) || !defined(BC_NUM_WIRED) || !defined(BC_NUM_CORE_SETS)
#error "the build names no design size"
#endif

constexpr unsigned NUM_CORES = BC_NUM_CORES;
constexpr unsigned FILES_PER_CORE = BC_FILES_PER_CORE;
constexpr unsigned NUM_FILES = NUM_CORES * FILES_PER_CORE;
constexpr unsigned NUM_IDS = BC_NUM_IDS;
constexpr unsigned WORDS = NUM_IDS / 64;
constexpr unsigned NUM_BANKS = BC_NUM_BANKS;
constexpr unsigned NUM_WIRED = BC_NUM_WIRED;
constexpr unsigned NUM_CORE_SETS = BC_NUM_CORE_SETS;
constexpr unsigned ROWS_PER_BANK = NUM_FILES / NUM_BANKS * WORDS;

inline const Geometry &built_size() {
  static const Geometry geometry{NUM_CORES, FILES_PER_CORE, NUM_IDS,
                                 NUM_BANKS, NUM_WIRED,      NUM_CORE_SETS};
  return geometry;
}

inline unsigned bank_of(unsigned file) { return built_size().bank_of(file); }

}  // namespace bc
