// =============================================================================
// h_check.h : converged frames and encoder outputs against H
// =============================================================================
#pragma once

#include <string>

#include "scoreboard.h"
#include "spb_model.h"

namespace tb {

// Model codeword of a job expected to converge or encode, kept in the entry.
// A decode outputs only its information bits, so the whole codeword comes from
// the model and is checked only once the design's output equals the model's
// bit for bit; the script also checks that the output is part of it.
void h_check_prepare(Expected& e, const spb::CopyView& copy, const spb::HarqProc* harq);

// Completion that equals the model bit for bit
void h_check_record(const Expected& e);

// Writes the recorded words to the build folder and checks them with galois
// (dv/scripts/h_check.py); does nothing when no word was recorded
void h_check_run(const std::string& test);

}  // namespace tb
