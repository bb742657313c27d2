#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "lpw_model.h"

using lpw::i64;
using lpw::u32;
using lpw::u64;

namespace {

std::unique_ptr<lpw::Model> model;
lpw::EgressExpect egress_head;
lpw::OutMsg out_head;
std::string text;

}  // namespace

lpw::Model *lpw_model_instance() { return model.get(); }

namespace {

// Inputs go to the fork as well, so that both branches see the same traffic.
template <typename Action>
void each_branch(Action action) {
  action(*model);
  if (lpw::Model *fork = model->fork()) action(*fork);
}

// An expected output that the testbench takes from the model is taken from the fork too. Where the
// two differ on any message but the one they disagree on, the check was made against one branch only.
template <typename Item, typename Same>
void fork_pop(std::deque<Item> lpw::Model::*queue, const Item &taken, bool exempt, Same same,
              const char *what) {
  lpw::Model *fork = model->fork();
  if (!fork || (fork->*queue).empty()) return;
  if (!exempt && !same((fork->*queue).front(), taken)) model->fork_note(what);
  (fork->*queue).pop_front();
}

bool same_out(const lpw::OutMsg &a, const lpw::OutMsg &b) {
  return a.beats == b.beats && a.valid_cycle == b.valid_cycle;
}

}  // namespace

extern "C" {

void lpw_model_create(int accounts, int inst_buckets, int pos_sets, int idx_buckets,
                      int records) {
  lpw::Sizes sizes;
  sizes.accounts = accounts;
  sizes.inst_buckets = inst_buckets;
  sizes.pos_sets = pos_sets;
  sizes.idx_buckets = idx_buckets;
  sizes.records = records;
  model = std::make_unique<lpw::Model>(sizes);
}

void lpw_model_set_option(const char *name, int value) {
  lpw::Timing &t = model->timing;
  if (!strcmp(name, "hold_last")) t.hold_last = value;
  if (!strcmp(name, "fail_closed_level")) t.fail_closed_level = value;
  if (!strcmp(name, "framing_forwarded")) t.framing_forwarded = value != 0;
  if (!strcmp(name, "audit_high_reset")) t.audit_high_reset = value;
  if (!strcmp(name, "kill_pin_delay")) t.kill_pin_delay = value;
  if (!strcmp(name, "trace")) t.trace = value != 0;
  if (!strcmp(name, "readback_grants")) t.readback_grants = value;
  if (!strcmp(name, "report_passes")) t.report_passes = value;
}

void lpw_model_reset() { model->reset(); }
void lpw_model_start(long long cycle) { model->start(cycle); }
int lpw_model_started() { return model->started() ? 1 : 0; }

void lpw_model_strat_beat(long long cycle, int port, long long data, int last) {
  each_branch([&](lpw::Model &m) { m.strat_beat(cycle, port, u64(data), last != 0); });
}

void lpw_model_rpt_beat(long long cycle, int port, long long data, int last) {
  each_branch([&](lpw::Model &m) { m.report_beat(cycle, port, u64(data), last != 0); });
}

void lpw_model_reg_write(int addr, int data) {
  each_branch([&](lpw::Model &m) { m.reg_write(u32(addr), u32(data)); });
}
void lpw_model_last_valid(int port, long long seq, long long cycle) {
  each_branch([&](lpw::Model &m) { m.last_beat_valid(port, u64(seq), cycle); });
}
void lpw_model_mark_stalled(int port) {
  each_branch([&](lpw::Model &m) { m.mark_stalled(port); });
}

void lpw_model_step(long long cycle, long long time, int rej_tready, int aud_tready,
                    int kill_global, int kill_sessions) {
  model->step(cycle, u64(time), u32(rej_tready), aud_tready != 0, kill_global != 0,
              u32(kill_sessions));
}

// EXPECTED OUTPUTS
int lpw_model_rej_pop(int port, long long *beat0, long long *beat1, long long *valid_cycle,
                      int *loose) {
  auto &queue = model->rej_out[port];
  if (queue.empty()) return 0;
  lpw::OutMsg m = queue.front();
  *beat0 = (long long)m.beats[0];
  *beat1 = (long long)m.beats[1];
  *valid_cycle = m.valid_cycle;
  *loose = m.loose_time ? 1 : 0;
  queue.pop_front();

  // The new order in doubt has a reject in the kept branch and perhaps none in the freed one.
  if (lpw::Model *fork = model->fork()) {
    auto ours = [&](const lpw::OutMsg &out) {
      return ((out.beats[0] >> 24) & 0xFF) == 1 &&
             model->fork_message(port, u32(out.beats[0] >> 32));
    };
    auto &other = fork->rej_out[port];
    if (!other.empty() && ours(other.front()) == ours(m)) {
      if (!ours(m) && !same_out(other.front(), m)) model->fork_note("a reject");
      other.pop_front();
    } else if (!ours(m)) {
      model->fork_note("a reject");
    }
  }
  return 1;
}

int lpw_model_aud_pop(long long *beat0, long long *beat1, int *beats, long long *valid_cycle) {
  auto &queue = model->aud_out;
  if (queue.empty()) return 0;
  lpw::OutMsg m = queue.front();
  *beat0 = (long long)m.beats[0];
  *beat1 = m.beats.size() > 1 ? (long long)m.beats[1] : 0;
  *beats = int(m.beats.size());
  *valid_cycle = m.valid_cycle;
  queue.pop_front();
  bool exempt = model->fork_message(int((m.beats[0] >> 18) & 7), u32(m.beats[0] >> 32));
  fork_pop(&lpw::Model::aud_out, m, exempt, same_out, "an audit record");
  return 1;
}

int lpw_model_egress_pop(int *port, int *lane, long long *seq, int *beats, int *abort,
                         int *accepted, int *stalled, int *cut, long long *first_in,
                         long long *header_cycle, long long *grant_cycle,
                         long long *verdict_cycle, int *waited) {
  if (model->egress.empty()) return 0;
  egress_head = model->egress.front();
  model->egress.pop_front();
  fork_pop(&lpw::Model::egress, egress_head,
           model->fork_holds(egress_head.port, egress_head.seq),
           [](const lpw::EgressExpect &a, const lpw::EgressExpect &b) {
             return a.port == b.port && a.seq == b.seq && a.abort == b.abort &&
                    a.accepted == b.accepted && a.verdict_cycle == b.verdict_cycle;
           },
           "a message on its session port");
  *port = egress_head.port;
  *lane = egress_head.lane;
  *seq = (long long)egress_head.seq;
  *beats = int(egress_head.beats.size());
  *abort = egress_head.abort ? 1 : 0;
  *accepted = egress_head.accepted ? 1 : 0;
  *stalled = egress_head.stalled ? 1 : 0;
  *cut = egress_head.late_fault ? 1 : 0;
  *first_in = egress_head.first_in;
  *header_cycle = egress_head.header_cycle;
  *grant_cycle = egress_head.grant_cycle;
  *verdict_cycle = egress_head.verdict_cycle;
  *waited = egress_head.waited;
  return 1;
}

long long lpw_model_egress_beat(int index) {
  return index < int(egress_head.beats.size()) ? (long long)egress_head.beats[index] : 0;
}

int lpw_model_verdict_pop(int *port, long long *seq, int *kind, int *reason, int *accept,
                          long long *header_cycle, long long *first_cycle,
                          long long *grant_cycle, long long *verdict_cycle, int *waited,
                          int *token, int *drop_beats) {
  if (model->verdicts.empty()) return 0;
  const lpw::VerdictInfo &v = model->verdicts.front();
  *port = v.port;
  *seq = (long long)v.seq;
  *kind = v.kind;
  *reason = v.reason;
  *accept = v.accept ? 1 : 0;
  *header_cycle = v.header_cycle;
  *first_cycle = v.first_cycle;
  *grant_cycle = v.grant_cycle;
  *verdict_cycle = v.verdict_cycle;
  *waited = v.waited;
  *token = int(v.token);
  *drop_beats = v.drop_beats;
  lpw::VerdictInfo taken = v;
  model->verdicts.pop_front();
  fork_pop(&lpw::Model::verdicts, taken, model->fork_holds(taken.port, taken.seq),
           [](const lpw::VerdictInfo &a, const lpw::VerdictInfo &b) {
             return a.port == b.port && a.seq == b.seq && a.reason == b.reason &&
                    a.accept == b.accept;
           },
           "a verdict");
  return 1;
}

// STATE
long long lpw_model_credit(int account) { return model->credit_used(account); }
long long lpw_model_firm() { return model->firm_used(); }
int lpw_model_live_orders() { return model->live_orders(); }
int lpw_model_open_orders() { return model->open_orders(); }
int lpw_model_idle() { return model->idle() ? 1 : 0; }
int lpw_model_mode(int account) { return model->mode(account); }
long long lpw_model_reject_count(int reason) { return (long long)model->reject_count(reason); }
int lpw_model_abort_level(int port) { return model->abort_level(port); }
long long lpw_model_abort_cycle(int port, long long seq) {
  long long cycle = model->take_abort_cycle(port, lpw::u64(seq));
  if (lpw::Model *fork = model->fork()) fork->take_abort_cycle(port, lpw::u64(seq));
  return cycle;
}
long long lpw_model_event_count(int event) { return (long long)model->event_count(event); }
long long lpw_model_stat(int which) {
  switch (which) {
    case 0: return (long long)model->ops_granted();
    case 1: return (long long)model->reports_granted();
    case 2: return (long long)model->order_slots();
    case 4: return (long long)model->pass_limit_cycles();
    default: return (long long)model->busy_order_slots();
  }
}

long long lpw_model_last_grant(int port, long long *seq) {
  u64 number;
  i64 grant = model->last_grant(port, &number);
  *seq = (long long)number;
  return (long long)grant;
}

int lpw_model_position(int index, long long *long_q, long long *short_q, int *live,
                       int *account, int *instrument) {
  const lpw::Position &pos = model->position(index);
  *long_q = pos.long_q;
  *short_q = pos.short_q;
  *live = pos.live;
  *account = pos.account;
  *instrument = int(pos.instrument);
  return pos.valid ? 1 : 0;
}

int lpw_model_find_position(int account, int instrument) {
  return model->find_position(account, u32(instrument));
}

int lpw_model_live_token(int port, int pick, int *token, int *session, int *side,
                         int *instrument, int *qty, int *filled, int *pending) {
  u32 t, i, q, f;
  int found = model->live_token(port, u32(pick), &t, session, side, &i, &q, &f, pending);
  *token = int(t);
  *instrument = int(i);
  *qty = int(q);
  *filled = int(f);
  return found;
}

int lpw_model_live_token_on(int port, int session, int pick, int *token, int *side,
                            int *instrument, int *qty, int *filled, int *pending) {
  u32 t, i, q, f;
  int found = model->live_token_on(port, session, u32(pick), &t, side, &i, &q, &f, pending);
  *token = int(t);
  *instrument = int(i);
  *qty = int(q);
  *filled = int(f);
  return found;
}

// SECOND RING
void lpw_model_ref_beat(long long cycle, long long data, int last) {
  each_branch([&](lpw::Model &m) { m.ref_beat(cycle, u64(data), last != 0); });
}
int lpw_model_ref_ready() { return model->ref_ready ? 1 : 0; }
long long lpw_model_account_tat(int account) { return model->account_tat(account); }
long long lpw_model_session_tat(int session) { return model->session_tat(session); }
int lpw_model_refprice(int slot, long long *price) {
  *price = model->refprice(slot).price;
  return model->refprice(slot).valid ? 1 : 0;
}
int lpw_model_inst_slot(int slot) {
  return model->instrument(slot).valid ? int(model->instrument(slot).instrument) : -1;
}
long long lpw_model_ring_stat(int which) {
  return (long long)(which == 0 ? model->readback_skips() : model->feed_applied());
}

const char *lpw_model_error() { return model->error.c_str(); }

const char *lpw_model_invariants() {
  text = model->check_invariants();
  return text.c_str();
}

// HASHES
int lpw_model_inst_hash(int instrument) { return int(lpw::inst_hash(u32(instrument))); }
int lpw_model_pos_hash(int instrument, int account) {
  return int(lpw::pos_hash(u32(instrument), u32(account)));
}
int lpw_model_token_hash(int token, int session) {
  return int(lpw::token_hash(u32(token), u32(session)));
}
}
