// =============================================================================
// spb_cov_dump.h : coverage data writer of the simulation models
// =============================================================================
#pragma once

extern "C" void spb_cov_write();
