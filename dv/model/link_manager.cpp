// Link-manager model: accepts, refuses or ignores remap requests after a delay
#include "ajr_model.h"

namespace ajr {

bool LinkManager::ready(std::mt19937_64& rng) {
  if (ready_probability_ >= 1.0) return true;
  return double(rng() % 10000) < ready_probability_ * 10000.0;
}

void LinkManager::request(const RemapRequest& req, int64_t now) {
  history_.push_back(req);
  if (stale_) {
    // A response to a request that is not outstanding, sent first
    Response old{true, (req.logical + 1) % 8, req.failed, req.spare, req.tag, true};
    queue_.push_back({old, now + 1, false});
    stale_ = false;
  }
  if (policy_ == Policy::silent) return;
  Response rsp{policy_ == Policy::accept, req.logical, req.failed, req.spare, req.tag};
  queue_.push_back({rsp, now + delay_, true});
}

bool LinkManager::response(int64_t now, Response& rsp) {
  if (queue_.empty() || queue_.front().due > now) return false;
  rsp = queue_.front().rsp;
  return true;
}

// The partner moves a lane only once the block has taken the accept
void LinkManager::taken() {
  if (queue_.empty()) return;
  const Pending& front = queue_.front();
  if (front.answers_request && front.rsp.accept)
    moves_.push_back({front.rsp.logical, front.rsp.failed, front.rsp.spare, front.rsp.tag});
  queue_.pop_front();
}

bool LinkManager::accepted(RemapRequest& req) {
  if (moves_.empty()) return false;
  req = moves_.front();
  moves_.pop_front();
  return true;
}

}  // namespace ajr
