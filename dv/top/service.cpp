// Service share and start latency measurement
#include "service.h"

#include <algorithm>
#include <cmath>

namespace yr {

ShareResult evaluate_shares(const ShareSettings& settings, const std::vector<ServiceSample>& samples) {
  ShareResult result;
  result.low_share.fill(1.0);
  result.high_share.fill(0.0);
  double weight_sum = 0.0;
  for (unsigned tenant : settings.tenants) weight_sum += settings.weight[tenant];
  if (settings.tenants.empty() || weight_sum == 0.0) {
    result.error = "no tenant with a weight to measure";
    return result;
  }

  for (size_t first = 0; first < samples.size(); ++first) {
    // Find the first sample a whole window later
    size_t last = first + 1;
    while (last < samples.size() && samples[last].start < samples[first].start + settings.window) ++last;
    if (last >= samples.size()) break;
    ++result.windows;

    // Weigh each tenant's array cycles by what a page of its jobs is charged
    std::array<double, kTenants> service{};
    double total = 0.0;
    for (unsigned tenant : settings.tenants) {
      uint64_t cycles = samples[last].value[tenant] - samples[first].value[tenant];
      service[tenant] = static_cast<double>(cycles) * settings.cost_per_cycle[tenant];
      total += service[tenant];
      if (cycles == 0) {
        result.starved.push_back("tenant " + std::to_string(tenant) + " in the window from cycle " +
                                 std::to_string(samples[first].start));
      }
    }
    // Share of the window's cycles with the array busy, in raw array cycles
    double busy = 0.0;
    for (unsigned tenant : settings.tenants) busy += static_cast<double>(samples[last].value[tenant] - samples[first].value[tenant]);
    result.lowest_busy_share =
        std::min(result.lowest_busy_share, busy / static_cast<double>(samples[last].start - samples[first].start));
    if (total == 0.0) continue;

    // Compare with the weight share
    for (unsigned tenant : settings.tenants) {
      double share = service[tenant] / total;
      double weight_share = settings.weight[tenant] / weight_sum;
      result.low_share[tenant] = std::min(result.low_share[tenant], share);
      result.high_share[tenant] = std::max(result.high_share[tenant], share);
      ShareCheck check = settings.check[tenant];
      if (check == ShareCheck::kReport) continue;
      double deviation = check == ShareCheck::kUpper ? std::max(0.0, share - weight_share) : std::fabs(share - weight_share);
      double relative = deviation / weight_share;
      result.worst_points = std::max(result.worst_points, 100.0 * deviation);
      if (relative >= result.worst_relative) {
        result.worst_relative = relative;
        result.worst_tenant = tenant;
        result.worst_window = samples[first].start;
        result.worst_share = share;
        result.worst_weight_share = weight_share;
      }
    }
  }
  if (result.windows == 0) {
    result.error = "the readings span no whole window";
    return result;
  }

  // Busy share over the whole measurement
  double busy = 0.0;
  for (unsigned tenant : settings.tenants) busy += static_cast<double>(samples.back().value[tenant] - samples.front().value[tenant]);
  result.busy_share = busy / static_cast<double>(samples.back().start - samples.front().start);
  return result;
}

}  // namespace yr
