// =============================================================================
// test_steps.h : waits shared by the top-level tests
// =============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "env.h"

namespace tb {

// Writes CQ_HEAD of every consumed completion ring up to the records seen
void service(Env& env);

// Steps and services the rings until done() holds, failing after limit cycles
void wait_for(Env& env, const std::function<bool()>& done, uint64_t limit, const std::string& what);

// Tags are unique within a test
bool completed(Env& env, int queue, int tag);

// Expected result of a job, waited for until it is accepted. Inline jobs reach
// the scoreboard when their header beat is accepted.
Expected& accepted_job(Env& env, int queue, int tag);

}  // namespace tb
