#include <algorithm>

#include "lpw_model.h"

namespace lpw {

// LATE ABORT
// Take at most one late abort in the cycle, for a cut message whose verdict was accept. The lane is
// free at once, so only the shared release queue and the port's late-abort queue can make it wait.
void Model::late_abort(i64 cycle) {
  for (const auto &m : cuts_)
    if (m->verdict_given && !m->accept) abort_cycles_[{m->port, m->seq}] = kCutRejected;
  cuts_.erase(std::remove_if(cuts_.begin(), cuts_.end(),
                             [](const std::shared_ptr<StratMsg> &m) {
                               return m->verdict_given && !m->accept;
                             }),
              cuts_.end());
  if (releases_at_start_ >= size_t(sizes_.release_depth)) return;
  for (int i = 0; i < kSessions; i++) {
    int lane = (rr_abort_ + i) % kSessions;
    for (auto it = cuts_.begin(); it != cuts_.end(); ++it) {
      StratMsg &msg = **it;
      if (msg.session() != lane || msg.cut_cycle < 0 || !msg.verdict_given) continue;
      if (cycle < std::max(msg.cut_cycle + 1, msg.verdict_cycle + 1)) continue;
      int port = msg.port;
      if (aborts_[port].size() >= size_t(sizes_.abort_depth)) {
        fail("late abort held back by a full late-abort queue, past the specified bound");
        continue;
      }
      release_push(cycle, msg);
      msg.released = true;
      abort_cycles_[{msg.port, msg.seq}] = cycle;

      OutMsg out;
      out.beats.push_back(u64(0x04) | (u64(msg.session() & 0xFF) << 8) |
                          (u64(kLateAbort) << 16) | (u64(msg.type() & 0xFF) << 24) |
                          (u64(msg.token()) << 32));
      out.beats.push_back(0);
      out.push_cycle = cycle;
      aborts_[port].push_back(out);
      reject_counts_[kLateAbort]++;
      event_counts_[kEvtLateAbort]++;
      rr_abort_ = (lane + 1) % kSessions;
      cuts_.erase(it);
      return;
    }
  }
}

i64 Model::take_abort_cycle(int port, u64 seq) {
  auto it = abort_cycles_.find({port, seq});
  if (it == abort_cycles_.end()) return -1;
  i64 cycle = it->second;
  abort_cycles_.erase(it);
  return cycle;
}

void Model::release_push(i64 cycle, const StratMsg &msg) {
  auto rpt = std::make_shared<Report>();
  rpt->release = true;
  rpt->release_kind = msg.kind();
  rpt->release_session = msg.session();
  rpt->release_token = msg.token();
  rpt->port = msg.session();
  Release entry;
  entry.rpt = rpt;
  entry.load = cycle;
  entry.head_from = cycle + 1;
  releases_.push_back(entry);
}

// Each port moves the oldest entry of its late-abort queue into its reject FIFO, from the cycle after
// the abort was taken, in a cycle without a verdict of the port and with the reject entry free.
void Model::abort_rejects(i64 cycle) {
  int inflight_port[kPorts] = {};
  bool verdict_now[kPorts] = {};
  for (const Op &op : inflight_) {
    if (!op.is_order || op.grant >= cycle || op.verdict < cycle) continue;
    inflight_port[op.msg->port]++;
    if (op.verdict == cycle) verdict_now[op.msg->port] = true;
  }
  for (int port = 0; port < kPorts; port++) {
    auto &queue = aborts_[port];
    if (queue.empty() || queue.front().push_cycle > cycle - 1 || verdict_now[port]) continue;
    if (rej_level(port) + inflight_port[port] + 1 > sizes_.rej_depth) continue;
    OutMsg out = queue.front();
    queue.pop_front();
    out.beats[1] = time_;
    out.push_cycle = cycle;
    rej_fifo_[port].push_back(out);
  }
}

// UNSETTLED ACCOUNT
// New orders that were not rejected in the framing group, kept for the cancels and replaces of their key
// granted two and four cycles later.
void Model::note_new_grant(const StratMsg &msg) {
  while (!new_grants_.empty() && new_grants_.front().grant < msg.grant_cycle - 16)
    new_grants_.pop_front();
  if (msg.kind() != kKindNew || msg.framing != kAccept) return;
  const SessionCfg &cfg = msg.bank_at_grant->session_cfg[msg.port * kSessions + msg.session()];
  if (!cfg.enable || cfg.account >= sizes_.accounts) return;
  new_grants_.push_back({msg.grant_cycle, msg.session(), msg.token()});
}

bool Model::account_unsettled(const StratMsg &msg) const {
  int kind = msg.kind();
  if (kind != kKindReplace && kind != kKindCancel) return false;
  for (const NewGrant &grant : new_grants_) {
    bool window = grant.grant == msg.grant_cycle - 2 || grant.grant == msg.grant_cycle - 4;
    if (window && grant.session == msg.session() && grant.token == msg.token()) return true;
  }
  return false;
}

}  // namespace lpw
