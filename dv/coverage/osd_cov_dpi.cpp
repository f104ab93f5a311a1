// =============================================================================
// osd_cov_dpi.cpp : coverage database named after the test
// =============================================================================

#include "svdpi.h"
#include "verilated.h"

#include <cstdlib>
#include <string>

// Tests of one build run side by side in one folder, so each writes its own
// database into OSD_COV_DIR. Without it the run keeps Verilator's default.
extern "C" void osd_cov_name(const char* test) {
    const char* folder = std::getenv("OSD_COV_DIR");
    if (folder == nullptr || *folder == '\0' || *test == '\0') return;
    Verilated::threadContextp()->coverageFilename(std::string(folder) + "/" + test + ".dat");
}
