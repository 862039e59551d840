// =============================================================================
// prof_monitor.cpp : DPI entry points of the profile manager monitor
// =============================================================================
#include "prof_monitor.h"

namespace tb {

ProfileMonitor& profile_monitor() {
  static ProfileMonitor monitor;
  return monitor;
}

}  // namespace tb

extern "C" void spb_mon_accept(int slot, int copy) {
  auto& monitor = tb::profile_monitor();
  if (monitor.on_accept) monitor.on_accept(slot, copy);
}

extern "C" void spb_mon_release(int copy) {
  auto& monitor = tb::profile_monitor();
  if (monitor.on_release) monitor.on_release(copy);
}
