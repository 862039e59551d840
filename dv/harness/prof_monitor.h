// =============================================================================
// prof_monitor.h : copy acceptances and releases seen at the profile manager
// =============================================================================
#pragma once

#include <functional>

namespace tb {

// Called at the clock edge of the event, before the APB access that
// completes at the same edge returns
struct ProfileMonitor {
  std::function<void(int slot, int copy)> on_accept;   // copy is {slot, copy bit}
  std::function<void(int copy)> on_release;
};

ProfileMonitor& profile_monitor();

}  // namespace tb
