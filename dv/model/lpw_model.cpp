#include "lpw_model.h"

#include <algorithm>
#include <cstdio>

namespace lpw {

// HASHES
// Bitwise CRC-32C, written from the polynomial rather than a table, to stay apart from the RTL.
u32 crc32c(const uint8_t *bytes, int count) {
  u32 crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc & 1) ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
  }
  return ~crc;
}

u32 inst_hash(u32 instrument) {
  uint8_t bytes[4];
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(instrument >> (8 * i));
  return crc32c(bytes, 4);
}

u32 pos_hash(u32 instrument, u32 account) {
  uint8_t bytes[6];
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(instrument >> (8 * i));
  bytes[4] = uint8_t(account);
  bytes[5] = uint8_t(account >> 8);
  return crc32c(bytes, 6);
}

u32 token_hash(u32 token, u32 session) {
  uint8_t bytes[5];
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(token >> (8 * i));
  bytes[4] = uint8_t(session);
  return crc32c(bytes, 5);
}

bool waivable(int reason) {
  return (reason >= kQtyZero && reason <= kTypeNotPermitted) ||
         (reason >= kPositionLimit && reason <= kFirmLimit) || reason == kRateAccount;
}

int StratMsg::kind() const {
  switch (type()) {
    case 1: return kKindNew;
    case 2: return kKindReplace;
    case 3: return kKindCancel;
    default: return kKindInvalid;
  }
}

// ARITHMETIC HELPERS
static i128 sat_notional(i64 price, u32 qty) {
  i128 product = i128(price) * i128(qty);
  if (product > i128(kWordMax)) return kWordMax;
  if (product < i128(kWordMin)) return kWordMin;
  return product;
}

static i64 credit_of(i64 price, u32 qty) {
  i128 notional = sat_notional(price, qty);
  if (notional < 0) notional = -notional;
  if (notional > i128(kWordMax)) notional = kWordMax;
  return i64(notional);
}

static u64 bits(const u32 *words, int low, int width) {
  u64 value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= u64(1) << i;
  }
  return value;
}

// CONSTRUCTION AND RESET
Model::Model(const Sizes &sizes) : sizes_(sizes) { reset(); }

void Model::reset() {
  started_ = false;
  for (int p = 0; p < kPorts; p++) {
    rx_[p].reset();
    discard_[p] = false;
    staged_[p].clear();
    rpt_rx_[p].clear();
    rpt_staged_[p].clear();
    rej_fifo_[p].clear();
    rej_beat_[p] = 0;
    port_live_[p].clear();
    forward_[p].clear();
    aborts_[p].clear();
    rej_valid[p] = false;
    rej_out[p].clear();
    seq_[p] = 0;
    last_grant_[p] = -1;
    last_grant_seq_[p] = 0;
  }
  rr_order_ = 0;
  rr_report_ = 0;
  inflight_.clear();
  cuts_.clear();
  rr_abort_ = 0;
  abort_cycles_.clear();
  releases_.clear();
  releases_at_start_ = 0;
  new_grants_.clear();
  writes_.clear();
  egress.clear();
  verdicts.clear();
  tbl_sel_ = 0;
  tbl_index_ = 0;
  for (auto &word : tbl_data_) word = 0;
  for (auto &bank : bank_) {
    bank.session_cfg.assign(kPorts * kSessions, SessionCfg());
    bank.limits.assign(sizes_.accounts, AccountLimits());
    for (auto &rate : bank.session_rate) rate = RateParams();
    bank.firm_limit = 0;
  }
  active_ = 0;
  active_bank_ = std::make_shared<const Bank>(bank_[0]);
  commit_pending_ = false;
  copy_done_ = -1;
  shadow_cmds_.clear();
  mode_.assign(sizes_.accounts, 0);
  kill_global_reg_ = false;
  kill_session_reg_ = 0;
  audit_high_ = u32(timing.audit_high_reset);
  stall_limit_ = 256;
  pin_history_.clear();
  mode_log_.clear();
  mode_writes_.clear();
  inst_.assign(2 * sizes_.inst_buckets * kInstSlots, InstEntry());
  refprice_.assign(2 * sizes_.inst_buckets * kInstSlots, RefPrice());
  positions_.assign(sizes_.pos_sets * kPosWays, Position());
  pos_net_.assign(sizes_.pos_sets * kPosWays, 0);
  credit_.assign(sizes_.accounts, 0);
  account_tat_.assign(sizes_.accounts, 0);
  for (auto &tat : session_tat_) tat = 0;
  firm_ = 0;
  records_.assign(sizes_.records, Record());
  index_.clear();
  bucket_count_[0].assign(sizes_.idx_buckets, 0);
  bucket_count_[1].assign(sizes_.idx_buckets, 0);
  free_list_.clear();
  never_used_ = 0;
  live_count_ = 0;
  open_count_ = 0;
  audit_fifo_.clear();
  aud_out.clear();
  audit_beat_ = 0;
  audit_any_ = false;
  audit_last_time_ = 0;
  aud_valid = false;
  for (auto &count : reject_counts_) count = 0;
  for (auto &count : event_counts_) count = 0;
  ops_granted_ = 0;
  reports_granted_ = 0;
  order_slots_ = 0;
  busy_order_slots_ = 0;
  walker_reset();
  ring_reset();
}

void Model::start(i64 first_cycle) {
  started_ = true;
  first_cycle_ = first_cycle;
}

void Model::fail(const std::string &text) {
  if (error.empty()) error = text;
}

// INGRESS
void Model::strat_beat(i64 cycle, int port, u64 data, bool last) {
  if (!started_) {
    fail("strategy beat accepted before the init sweep ended");
    return;
  }
  if (discard_[port]) {
    if (last) discard_[port] = false;
    return;
  }
  auto &msg = rx_[port];
  if (!msg) {
    msg = std::make_shared<StratMsg>();
    msg->port = port;
    msg->seq = seq_[port]++;
    msg->first_cycle = cycle;
  }
  int index = int(msg->beats.size());
  msg->beats.push_back(data);
  if (index == 1) msg->second_cycle = cycle;
  if (index == 0) {
    int kind = msg->kind();
    msg->expect_beats = (kind == kKindNew || kind == kKindReplace) ? 8 : 4;
  }

  bool staged_now = false;
  if (!msg->header_done) {
    if (last && index < 3) {
      msg->framing = kFraming;
      msg->complete = true;
      staged_now = true;
    } else if (index == 3) {
      staged_now = true;
      if (msg->expect_beats == 4) {
        msg->complete = true;
        // A bad type has no length of its own, so running past beat 3 is no framing fault.
        if (!last) {
          if (msg->kind() == kKindCancel) msg->framing = kFraming;
          msg->tail_discarded = true;
          discard_[port] = true;
        }
      } else if (last) {
        msg->framing = kFraming;
        msg->complete = true;
      }
    }
    if (staged_now) {
      msg->header_done = true;
      msg->header_cycle = cycle;
      if (msg->framing == kAccept) {
        if (msg->kind() == kKindInvalid)
          msg->framing = kBadType;
        else if (msg->session() >= kSessions)
          msg->framing = kBadSession;
      }
      msg->forwarded =
          msg->framing == kAccept || (msg->framing == kFraming && timing.framing_forwarded);
      if (msg->forwarded) forward_[port].push_back(msg);
      staged_[port].push_back(msg);
    }
  } else {
    if (last && index < 7) {
      msg->late_fault = true;
      msg->complete = true;
    } else if (index == 7) {
      msg->complete = true;
      if (!last) {
        msg->late_fault = true;
        discard_[port] = true;
      }
    }
  }
  if (msg->complete) {
    msg->cut_beats = int(msg->beats.size());
    msg->last_cycle = cycle;
    msg.reset();
  }
}

void Model::mark_stalled(int port) {
  auto &msg = rx_[port];
  if (!msg || !msg->header_done) {
    fail("stall marked on a port with no open message tail");
    return;
  }
  msg->stalled = true;
  msg->late_fault = true;
  msg->complete = true;
  msg->cut_beats = int(msg->beats.size());
  msg->last_cycle = cycle_;
  discard_[port] = true;
  msg.reset();
}

// REPORT INGRESS
void Model::report_beat(i64 cycle, int port, u64 data, bool last) {
  if (!started_) {
    fail("report beat accepted before the init sweep ended");
    return;
  }
  rpt_rx_[port].push_back(data);
  if (!last) return;
  auto rpt = std::make_shared<Report>();
  rpt->port = port;
  rpt->beats = rpt_rx_[port];
  rpt->last_cycle = cycle;
  rpt_rx_[port].clear();
  bool bad = rpt->beats.size() != 4;
  if (!bad) {
    int type = rpt->type();
    bad = type < 0x11 || type > 0x15 || rpt->session() != port ||
          (type == 0x14 && (rpt->rejected_type() < 1 || rpt->rejected_type() > 3)) ||
          (type == 0x11 && rpt->fill_qty() == 0);
  }
  if (bad) {
    event_counts_[kEvtMalformedRpt]++;
    return;
  }
  rpt_staged_[port].push_back(rpt);
}

// CONTROL
void Model::reg_write(u32 addr, u32 data) { writes_.push_back({addr, data}); }

void Model::apply_write(u32 addr, u32 data) {
  if (timing.trace) printf("model %lld: write %04x %08x\n", (long long)cycle_, addr, data);
  if (addr == kRegCtrl) {
    if (data & 1) commit_pending_ = true;
    if (data & 2) {
      for (auto &count : reject_counts_) count = 0;
      for (auto &count : event_counts_) count = 0;
    }
  } else if (addr == kRegKillGlobal) {
    kill_global_reg_ = data & 1;
    kill_epoch_++;
  } else if (addr == kRegKillSession) {
    kill_session_reg_ = data & 0xFF;
    kill_epoch_++;
  } else if (addr == kRegAuditHigh) {
    audit_high_ = data;
  } else if (addr == kRegStallLimit) {
    stall_limit_ = data;
  } else if (addr == kRegTblSel) {
    tbl_sel_ = data & 0xFF;
  } else if (addr == kRegTblIndex) {
    tbl_index_ = data & 0xFFFF;
  } else if (addr >= kRegTblData && addr < kRegTblData + 4 * kTblWords) {
    tbl_data_[(addr - kRegTblData) / 4] = data;
  } else if (addr == kRegTblCmd) {
    u32 command = data & 3;
    bool banked = tbl_sel_ == kTblSessionCfg || tbl_sel_ == kTblAccountLim ||
                  tbl_sel_ == kTblSessionRate || tbl_sel_ == kTblFirmLim;
    if (host_command(command) || (command != 1 && command != 2)) return;
    if (banked && commit_busy()) {
      ShadowCommand shadow;
      shadow.write = command == 2;
      shadow.table = tbl_sel_;
      shadow.index = tbl_index_;
      std::copy(tbl_data_, tbl_data_ + kTblWords, shadow.data);
      shadow_cmds_.push_back(shadow);
    } else if (command == 2) {
      table_write();
    } else {
      table_read();
    }
  } else if (addr >= kRegMode && addr < kRegMode + 4 * u32(sizes_.accounts)) {
    int account = int((addr - kRegMode) / 4);
    mode_log_.push_back({cycle_, account, mode_[account]});
    mode_[account] = int(data & 3);
    kill_epoch_++;
  }
}

void Model::table_write() {
  const u32 *w = tbl_data_;
  u32 index = tbl_index_;
  Bank &shadow = bank_[active_ ^ 1];
  switch (tbl_sel_) {
    case kTblInstrument:
      if (index < inst_.size()) {
        InstEntry &e = inst_[index];
        e.instrument = u32(bits(w, 0, 32));
        e.valid = bits(w, 32, 1);
        e.restricted = bits(w, 33, 1);
        e.collar_mode = int(bits(w, 34, 2));
        e.lot_shift = int(bits(w, 36, 5));
        e.collar_frac = u32(bits(w, 48, 16));
        e.lot_inv = u32(bits(w, 64, 32));
        e.lot_max = u32(bits(w, 96, 32));
        e.collar_ticks = u32(bits(w, 128, 32));
      }
      break;
    case kTblRefPrice:
      if (index < refprice_.size()) {
        refprice_[index].price = i64(bits(w, 0, 64));
        refprice_[index].valid = bits(w, 64, 1);
      }
      break;
    case kTblSessionCfg:
      if (index < u32(kPorts * kSessions)) {
        shadow.session_cfg[index].account = int(bits(w, 0, 9));
        shadow.session_cfg[index].enable = bits(w, 9, 1);
      }
      break;
    case kTblAccountLim:
      if (index < u32(sizes_.accounts)) {
        AccountLimits &l = shadow.limits[index];
        l.credit_limit = i64(bits(w, 0, 64));
        l.long_limit = i64(bits(w, 64, 64));
        l.short_limit = i64(bits(w, 128, 64));
        l.max_notional = i64(bits(w, 192, 64));
        l.min_notional = i64(bits(w, 256, 64));
        l.max_qty = u32(bits(w, 320, 32));
        l.buy_allow = bits(w, 352, 1);
        l.sell_allow = bits(w, 353, 1);
        l.type_allow = u32(bits(w, 360, 8));
        l.rate_interval = u32(bits(w, 384, 32));
        l.rate_burst = u32(bits(w, 416, 32));
      }
      break;
    case kTblSessionRate:
      if (index < u32(kSessions)) {
        shadow.session_rate[index].interval = w[0];
        shadow.session_rate[index].burst = w[1];
      }
      break;
    case kTblFirmLim:
      if (index == 0) shadow.firm_limit = i64(bits(w, 0, 64));
      break;
    case kTblMode:
      if (index < u32(sizes_.accounts))
        mode_writes_.push_back({cycle_ + timing.table_arrival, int(index), int(w[0] & 3)});
      break;
    case kTblMoveInst:
      if (index < inst_.size() && w[0] < inst_.size()) {
        inst_[w[0]] = inst_[index];
        refprice_[w[0]] = refprice_[index];
        inst_[index].valid = false;
        refprice_[index].valid = false;
      }
      break;
    default:
      break;
  }
}

// A read of a banked table or of a mode leaves the entry in the data words, with every bit
// outside its fields zero. Readbacks and instrument reads load them when they read.
void Model::table_read() {
  u32 entries;
  switch (tbl_sel_) {
    case kTblSessionCfg: entries = u32(kPorts * kSessions); break;
    case kTblAccountLim:
    case kTblMode: entries = u32(sizes_.accounts); break;
    case kTblSessionRate: entries = u32(kSessions); break;
    case kTblFirmLim: entries = 1; break;
    default: return;
  }
  if (tbl_index_ >= entries) return;
  TableRead read;
  read.table = int(tbl_sel_);
  read.index = tbl_index_;
  table_words(read);
  std::copy(read.words, read.words + kTblWords, tbl_data_);
}

// Shadow-bank commands wait while a commit waits or its copy runs, and then act in order.
void Model::shadow_drain() {
  if (shadow_cmds_.empty() || commit_busy()) return;
  u32 sel = tbl_sel_;
  u32 index = tbl_index_;
  u32 data[kTblWords];
  std::copy(tbl_data_, tbl_data_ + kTblWords, data);
  for (const ShadowCommand &shadow : shadow_cmds_) {
    tbl_sel_ = shadow.table;
    tbl_index_ = shadow.index;
    if (shadow.write) {
      std::copy(shadow.data, shadow.data + kTblWords, tbl_data_);
      table_write();
    } else {
      table_read();
      std::copy(tbl_data_, tbl_data_ + kTblWords, data);
    }
  }
  shadow_cmds_.clear();
  tbl_sel_ = sel;
  tbl_index_ = index;
  std::copy(data, data + kTblWords, tbl_data_);
}

// Mode as seen in a cycle: every write accepted before that cycle.
int Model::mode_at(int account, i64 cycle) const {
  int mode = mode_[account];
  for (auto it = mode_log_.rbegin(); it != mode_log_.rend() && it->cycle >= cycle; ++it) {
    if (it->account == account) mode = it->old_mode;
  }
  return mode;
}

// LOOKUPS
int Model::lookup_instrument(u32 instrument) const {
  u32 hash = inst_hash(instrument);
  u32 mask = u32(sizes_.inst_buckets - 1);
  u32 bucket[2] = {hash & 0xFFF & mask, (hash >> 16) & 0xFFF & mask};
  for (int way = 0; way < 2; way++) {
    for (int slot = 0; slot < kInstSlots; slot++) {
      int index = int(way * sizes_.inst_buckets * kInstSlots + bucket[way] * kInstSlots + slot);
      if (inst_[index].valid && inst_[index].instrument == instrument) return index;
    }
  }
  return -1;
}

int Model::find_record(int session, u32 token) const {
  if (key(session, token) == walker_hidden_) return -1;
  auto it = index_.find(key(session, token));
  return it == index_.end() ? -1 : it->second;
}

int Model::find_position(int account, u32 instrument) const {
  int set = int(pos_hash(instrument, u32(account)) & 0xFFF & u32(sizes_.pos_sets - 1));
  for (int way = 0; way < kPosWays; way++) {
    const Position &pos = positions_[set * kPosWays + way];
    if (pos.valid && pos.account == account && pos.instrument == instrument)
      return set * kPosWays + way;
  }
  return -1;
}

// ARBITRATION
void Model::order_grant(i64 cycle) {
  order_slots_++;
  if (readback_skip(cycle)) return;
  int inflight_all = 0;
  int inflight_port[kPorts] = {};
  for (const Op &op : inflight_) {
    if (!op.is_order || op.verdict < cycle) continue;
    inflight_all++;
    inflight_port[op.msg->port]++;
  }
  bool audit_room = sizes_.audit_depth - audit_level() - inflight_all >= timing.audit_margin;
  bool any_staged = false;
  int chosen = -1;
  for (int i = 0; i < kPorts; i++) {
    int port = (rr_order_ + i) % kPorts;
    if (staged_[port].empty() || staged_[port].front()->header_cycle > cycle - 1) continue;
    any_staged = true;
    bool credit = sizes_.rej_depth - rej_level(port) - inflight_port[port] >= 2;
    if (credit && audit_room && chosen < 0) chosen = port;
  }
  if (any_staged) busy_order_slots_++;
  readback_grant(cycle, chosen >= 0);
  if (chosen < 0) return;

  rr_order_ = (chosen + 1) % kPorts;
  auto msg = staged_[chosen].front();
  staged_[chosen].pop_front();
  ops_granted_++;
  i64 header = msg->header_cycle;
  i64 free_grant = is_even(header + 1) ? header + 1 : header + 2;
  msg->granted = true;
  msg->grant_cycle = cycle;
  last_grant_[chosen] = cycle;
  last_grant_seq_[chosen] = msg->seq;
  msg->hold = ((cycle - header) & 1) != 0;
  msg->waited = int((cycle - free_grant) / 2);
  msg->verdict_cycle = cycle + timing.verdict_offset + (msg->hold ? 1 : 0);
  msg->bank_at_grant = active_bank_;
  msg->grant_time = i64(time_);
  note_new_grant(*msg);

  bool pin_global = false;
  u32 pin_session = 0;
  if (int(pin_history_.size()) >= timing.kill_pin_delay) {
    const auto &entry = pin_history_[pin_history_.size() - size_t(timing.kill_pin_delay)];
    pin_global = entry.first;
    pin_session = entry.second;
  }
  int session = msg->session();
  msg->kill_global = kill_global_reg_ || pin_global;
  msg->kill_session =
      session < kSessions && ((((kill_session_reg_ | pin_session) >> session) & 1) != 0);

  // A replace of a key whose report is held is rejected and does not extend the hold.
  if (msg->kind() == kKindReplace && session < kSessions) {
    if (!rpt_staged_[session].empty()) {
      const auto &rpt = rpt_staged_[session].front();
      if (rpt->held && rpt->token() == msg->token()) msg->replace_held = true;
    }
    if (!releases_.empty() && releases_.front().rpt->held &&
        releases_.front().rpt->release_session == session &&
        releases_.front().rpt->release_token == msg->token())
      msg->replace_held = true;
  }

  // A report or release of the key granted in the cycle before has started its lookup ahead of
  // this replace's record write, so it is replayed.
  if (msg->kind() == kKindReplace && msg->framing == kAccept && !msg->replace_held) {
    auto replay = [&](Report &rpt) {
      if (rpt.lookup_grant == cycle - 1) rpt.replayed_grant = rpt.lookup_grant;
    };
    if (!rpt_staged_[session].empty() && rpt_staged_[session].front()->token() == msg->token())
      replay(*rpt_staged_[session].front());
    if (!releases_.empty() && releases_.front().rpt->release_session == session &&
        releases_.front().rpt->release_token == msg->token())
      replay(*releases_.front().rpt);
  }

  Op op;
  op.is_order = true;
  op.msg = msg;
  op.grant = cycle;
  op.eval = cycle + timing.eval_offset;
  op.verdict = msg->verdict_cycle;
  inflight_.push_back(op);
}

// A replace of the key holds reports and releases from G + 1 to G + 9.
bool Model::release_held(const Report &rpt, i64 cycle) const {
  int session = rpt.release ? rpt.release_session : rpt.port;
  u32 token = rpt.release ? rpt.release_token : rpt.token();
  for (const Op &op : inflight_) {
    if (!op.is_order) continue;
    const StratMsg &msg = *op.msg;
    if (msg.kind() == kKindReplace && msg.framing == kAccept && !msg.replace_held &&
        msg.session() == session && msg.token() == token && op.grant <= cycle - 1 &&
        cycle <= op.grant + timing.hold_last)
      return true;
  }
  return false;
}

// Keys of the replaces that count at the report arbiter in A: beat 0 names a replace, its second
// beat (or its only beat) was taken by A - 2, and it is the oldest header of its port that is not
// granted by A - 1. The key is the session byte and token of beat 0, whatever the framing of the
// message.
std::vector<u64> Model::counted_replaces(i64 cycle) const {
  std::vector<u64> keys;
  for (int port = 0; port < kPorts; port++) {
    const StratMsg *msg = !staged_[port].empty() ? staged_[port].front().get() : rx_[port].get();
    if (!msg || msg->beats.empty() || msg->type() != 2) continue;
    if (msg->granted && msg->grant_cycle <= cycle - 1) continue;
    i64 second =
        msg->beats.size() >= 2 ? msg->second_cycle : (msg->complete ? msg->first_cycle : -1);
    if (second < 0 || second > cycle - 2) continue;
    keys.push_back(key(msg->session(), msg->token()));
  }
  return keys;
}

// A report granted at the report arbiter in A starts its lookup and is placed in the report cycle
// A + 2. It stays staged, and a release stays at the head of its queue, until that cycle.
// Candidates are taken in the order release, then ports from rr. One whose key a counted replace
// carries, and that does not count as held, is deferred while it has been passed over fewer than
// 7 times, and the grant goes to the first candidate that is not deferred. Deferred candidates
// ahead of it are passed over. When every candidate is deferred, the first one is granted and none
// is passed over.
void Model::report_grant(i64 cycle) {
  const std::vector<u64> replaces = counted_replaces(cycle);
  auto marked = [&](u64 entry_key) {
    return std::find(replaces.begin(), replaces.end(), entry_key) != replaces.end();
  };
  struct Candidate {
    std::shared_ptr<Report> rpt;
    int port;  // -1 for the release
    bool deferred;
  };
  std::vector<Candidate> candidates;
  bool at_limit = false;
  if (!releases_.empty() && releases_.front().load <= cycle - 1 &&
      releases_.front().rpt->lookup_grant < 0) {
    Report &head = *releases_.front().rpt;
    if (release_held(head, cycle)) {
      head.held = true;
      event_counts_[16]++;
    } else {
      bool mark = !head.held && releases_.front().head_from <= cycle - 1 &&
                  marked(key(head.release_session, head.release_token));
      at_limit |= mark && head.passes >= timing.report_passes;
      candidates.push_back(
          {releases_.front().rpt, -1, mark && head.passes < timing.report_passes});
    }
  }
  // Ports are looked at only when the release does not take the cycle outright.
  if (candidates.empty() || candidates.front().deferred) {
    for (int i = 0; i < kPorts; i++) {
      int port = (rr_report_ + i) % kPorts;
      if (rpt_staged_[port].empty()) continue;
      auto &rpt = rpt_staged_[port].front();
      if (rpt->last_cycle > cycle - timing.report_stage || rpt->lookup_grant >= 0) continue;
      if (release_held(*rpt, cycle)) {
        rpt->held = true;
        event_counts_[16]++;
        continue;
      }
      bool mark = !rpt->held && marked(key(port, rpt->token()));
      at_limit |= mark && rpt->passes >= timing.report_passes;
      candidates.push_back({rpt, port, mark && rpt->passes < timing.report_passes});
    }
  }
  if (at_limit) pass_limit_cycles_++;
  std::shared_ptr<Report> chosen;
  int chosen_port = -1;
  size_t pick = candidates.size();
  for (size_t i = 0; i < candidates.size(); i++) {
    if (!candidates[i].deferred) {
      pick = i;
      break;
    }
  }
  if (pick < candidates.size()) {
    for (size_t i = 0; i < pick; i++) {
      candidates[i].rpt->passes++;
      if (timing.trace)
        printf("model %lld: report arbiter passes over %s %d (count %d)\n", (long long)cycle,
               candidates[i].port < 0 ? "the release" : "port", candidates[i].port,
               candidates[i].rpt->passes);
    }
  } else if (!candidates.empty()) {
    pick = 0;
  }
  if (pick < candidates.size()) {
    chosen = candidates[pick].rpt;
    chosen_port = candidates[pick].port;
    if (chosen_port >= 0) rr_report_ = (chosen_port + 1) % kPorts;
  }

  // grants of two cycles ago become final or are replayed
  auto settle = [&](Report &rpt) {
    if (rpt.lookup_grant != cycle - timing.report_lookup) return false;
    rpt.lookup_grant = -1;
    if (rpt.replayed_grant == cycle - timing.report_lookup) {
      rpt.held = true;
      return false;
    }
    reports_granted_++;
    return true;
  };
  for (int port = 0; port < kPorts; port++) {
    if (!rpt_staged_[port].empty() && settle(*rpt_staged_[port].front()))
      rpt_staged_[port].pop_front();
  }
  if (!releases_.empty() && settle(*releases_.front().rpt)) {
    releases_.pop_front();
    if (!releases_.empty())
      releases_.front().head_from = std::max(releases_.front().head_from, cycle + 1);
  }

  if (!chosen) return;
  chosen->grant_cycle = cycle;
  chosen->lookup_grant = cycle;
  chosen->place_cycle = cycle + timing.report_lookup;
  Op op;
  op.is_order = false;
  op.rpt = chosen;
  op.grant = chosen->place_cycle;
  op.eval = op.grant + timing.eval_offset;
  op.verdict = op.eval;  // no verdict, and orders granted after it keep their order in the queue
  inflight_.push_back(op);
}

// ORDER EVALUATION
void Model::evaluate_order(StratMsg &msg) {
  msg.evaluated = true;
  const Bank &bank = *msg.bank_at_grant;
  int kind = msg.kind();
  int session = msg.session();
  u32 token = msg.token();
  std::vector<int> fails;
  int account = -1;

  auto finish = [&](bool effects_ok) {
    int reject = 0;
    int waived = 0;
    bool monitor = account >= 0 && mode_at(account, msg.grant_cycle + timing.mode_offset) == 1;
    for (int code : fails) {
      if (monitor && waivable(code)) {
        if (waived == 0 || code < waived) waived = code;
      } else if (reject == 0 || code < reject) {
        reject = code;
      }
    }
    msg.accept = reject == 0 && effects_ok;
    msg.reason = reject;
    msg.audit_reason = reject ? reject : waived;
    msg.account = account;
    return msg.accept;
  };

  auto record_credit = [&]() {
    msg.credit_used = account >= 0 ? u64(credit_[account]) : 0;
    if (is_fork_ && msg.port == fork_port_ && msg.seq == fork_seq_) {
      fork_evaluated_ = true;
      fork_reason_ = msg.reason;
      fork_audit_reason_ = msg.audit_reason;
      fork_accept_ = msg.accept;
      fork_credit_ = msg.credit_used;
    }
    if (timing.trace)
      printf("model %lld: order port %d seq %llu kind %d token %x session %d side %d qty %u G %lld "
             "reason %d accept %d account %d credit %lld\n",
             (long long)cycle_, msg.port, (unsigned long long)msg.seq, kind, token, session,
             msg.side(), msg.qty(), (long long)msg.grant_cycle, msg.reason, msg.accept ? 1 : 0, account,
             account >= 0 ? (long long)credit_[account] : 0LL);
  };

  // framing group and fail closed
  if (msg.framing != kAccept) {
    fails.push_back(msg.framing);
    finish(false);
    record_credit();
    return;
  }
  // a cancel only lowers exposure, so a disabled session configuration passes it
  const SessionCfg &cfg = bank.session_cfg[msg.port * kSessions + session];
  if (kind != kKindCancel && (!cfg.enable || cfg.account >= sizes_.accounts)) {
    fails.push_back(kSessionDisabled);
    finish(false);
    record_credit();
    return;
  }
  if (msg.fail_closed) {
    fails.push_back(kFailClosed);
    finish(false);
    record_credit();
    return;
  }

  walker_fork_free(msg);
  int ptr = find_record(session, token);
  bool unsettled = account_unsettled(msg);
  if (ptr >= 0 && records_[ptr].walker_doubt) walker_alternative(msg);
  if (ptr >= 0 && records_[ptr].walker_killed && kind != kKindNew)
    walker_killed_ops[kind == kKindCancel ? 0 : 1]++;

  // cancel
  if (kind == kKindCancel) {
    if (ptr < 0) {
      fails.push_back(kUnknownToken);
    } else {
      account = unsettled ? -1 : records_[ptr].account;
      if (records_[ptr].owner != msg.port) fails.push_back(kNotOwner);
      if (records_[ptr].cancel_pending) fails.push_back(kCancelPending);
      walker_race_check(msg, ptr);
    }
    if (finish(true)) {
      records_[ptr].cancel_pending = true;
      if (msg.walker_race) walker_races.push_back({msg.port, msg.seq, token});
    }
    record_credit();
    return;
  }

  // new order and replace
  Record *rec = nullptr;
  if (kind == kKindNew) {
    account = cfg.account;
  } else if (ptr >= 0) {
    rec = &records_[ptr];
    account = unsettled ? -1 : rec->account;
  }
  const AccountLimits *lim = account >= 0 ? &bank.limits[account] : nullptr;
  int mode = account >= 0 ? mode_at(account, msg.grant_cycle + timing.mode_offset) : 0;
  u32 qty = msg.qty();
  i64 price = msg.price();
  int side = msg.side();
  int order_type = msg.order_type();
  InstEntry inst_entry;
  RefPrice ref_entry;
  int inst = lookup_instrument_at(msg.instrument(), msg.grant_cycle, &inst_entry, &ref_entry);
  i64 notional_signed = i64(sat_notional(price, qty));
  i64 credit_new = credit_of(price, qty);

  // exposure deltas
  i64 own_delta = 0;
  i64 credit_delta = 0;
  int pos_index = -1;
  bool pos_alloc = false;
  bool set_full = false;
  if (kind == kKindNew) {
    own_delta = qty;
    credit_delta = credit_new;
    if (inst >= 0) {
      int set = int(pos_hash(msg.instrument(), u32(account)) & 0xFFF & u32(sizes_.pos_sets - 1));
      pos_index = find_position(account, msg.instrument());
      if (pos_index < 0) {
        for (int way = 0; way < kPosWays && pos_index < 0; way++) {
          if (!positions_[set * kPosWays + way].valid) {
            pos_index = set * kPosWays + way;
            pos_alloc = true;
          }
        }
        set_full = pos_index < 0;
      }
    }
  } else if (rec) {
    own_delta = qty > rec->qty ? i64(qty) - i64(rec->qty) : 0;
    credit_delta = credit_new > rec->notional_res ? credit_new - rec->notional_res : 0;
    pos_index = rec->pos_set * kPosWays + rec->pos_way;
  }

  // kill and mode
  if (msg.kill_global) fails.push_back(kKillGlobal);
  if (msg.kill_session) fails.push_back(kKillSession);
  if (account >= 0 && mode == 3) fails.push_back(kKillAccount);
  if (account >= 0 && mode == 2 && (kind == kKindNew || own_delta > 0 || credit_delta > 0))
    fails.push_back(kDrain);

  // static checks
  if (qty == 0) fails.push_back(kQtyZero);
  if (lim && qty > lim->max_qty) fails.push_back(kQtyMax);
  if (inst >= 0) {
    const InstEntry &e = inst_entry;
    bool low_clear = e.lot_shift == 0 || (qty & ((u32(1) << e.lot_shift) - 1)) == 0;
    u32 odd_part = u32(u64(qty >> e.lot_shift) * e.lot_inv);
    if (!low_clear || odd_part > e.lot_max) fails.push_back(kLotSize);
    if (e.collar_mode == 1 || e.collar_mode == 2) {
      const RefPrice &ref = ref_entry;
      if (!ref.valid) {
        fails.push_back(kNoRefPrice);
      } else {
        i128 band;
        if (e.collar_mode == 1) {
          band = e.collar_ticks;
        } else {
          i128 magnitude = ref.price < 0 ? -i128(ref.price) : i128(ref.price);
          band = (magnitude * i128(e.collar_frac)) >> 16;
        }
        if (side == 0 && i128(price) > i128(ref.price) + band) fails.push_back(kCollar);
        if (side == 1 && i128(price) < i128(ref.price) - band) fails.push_back(kCollar);
      }
    }
    if (e.restricted) fails.push_back(kRestricted);
  }
  if (lim && (notional_signed > lim->max_notional || notional_signed < lim->min_notional))
    fails.push_back(kNotional);
  if (side > 1 || (lim && side == 0 && !lim->buy_allow) || (lim && side == 1 && !lim->sell_allow))
    fails.push_back(kSideNotPermitted);
  if (order_type >= 8 || (lim && !((lim->type_allow >> order_type) & 1)))
    fails.push_back(kTypeNotPermitted);

  // structural checks
  if (inst < 0) fails.push_back(kUnknownInstrument);
  u32 hash = token_hash(token, u32(session));
  u32 mask = u32(sizes_.idx_buckets - 1);
  int bucket0 = int(hash & 0xFFF & mask);
  int bucket1 = int((hash >> 16) & 0xFFF & mask);
  if (kind == kKindNew) {
    if (ptr >= 0) fails.push_back(kDupToken);
    if (bucket_count_[0][bucket0] >= kIdxSlots && bucket_count_[1][bucket1] >= kIdxSlots)
      fails.push_back(kIndexFull);
    if (free_list_.empty() && never_used_ >= sizes_.records) fails.push_back(kRecordsFull);
    if (set_full) fails.push_back(kPositionSetFull);
  } else {
    if (!rec) {
      fails.push_back(kUnknownToken);
    } else {
      if (rec->owner != msg.port) fails.push_back(kNotOwner);
      if ((side & 1) != rec->side || msg.instrument() != rec->instrument)
        fails.push_back(kReplaceMismatch);
      if (rec->replace_pending) fails.push_back(kReplacePending);
      if (rec->cancel_pending) fails.push_back(kCancelPending);
      if (msg.replace_held) fails.push_back(kReplaceHeld);
      if (qty <= rec->filled) fails.push_back(kReplaceBelowFilled);
    }
  }
  int own_side = rec ? rec->side : (side & 1);
  i64 own_word = 0;
  if (pos_index >= 0 && !pos_alloc)
    own_word = own_side == 0 ? positions_[pos_index].long_q : positions_[pos_index].short_q;
  bool have_pos = pos_index >= 0 && (kind == kKindNew ? inst >= 0 : rec != nullptr);
  if (account >= 0) {
    if ((have_pos && i128(own_word) + own_delta > i128(kWordMax)) ||
        i128(credit_[account]) + credit_delta > i128(kWordMax) ||
        i128(firm_) + credit_delta > i128(kWordMax))
      fails.push_back(kOverflow);
  }

  // limits
  u64 now = u64(msg.grant_time);
  bool rate_session_on = bank.session_rate[session].interval != 0;
  bool rate_account_on = lim && lim->rate_interval != 0;
  if (lim) {
    i64 limit = own_side == 0 ? lim->long_limit : lim->short_limit;
    if (have_pos && i128(own_word) + own_delta > i128(limit)) fails.push_back(kPositionLimit);
    if (i128(credit_[account]) + credit_delta > i128(lim->credit_limit))
      fails.push_back(kCreditLimit);
    if (i128(firm_) + credit_delta > i128(bank.firm_limit)) fails.push_back(kFirmLimit);
    if (rate_account_on && i128(u64(account_tat_[account])) - i128(now) > i128(lim->rate_burst))
      fails.push_back(kRateAccount);
  }
  if (rate_session_on && !unsettled && i128(u64(session_tat_[session])) - i128(now) >
                                           i128(bank.session_rate[session].burst))
    fails.push_back(kRateSession);

  // An unsettled replace keeps only the codes that need no account, up to POSITION_SET_FULL.
  if (kind == kKindReplace && unsettled) {
    fails.erase(std::remove_if(fails.begin(), fails.end(),
                               [](int code) { return code > kPositionSetFull; }),
                fails.end());
    if (fails.empty()) fails.push_back(kAccountUnsettled);
  }

  if (!finish(account >= 0)) {
    record_credit();
    return;
  }

  // commit
  if (rate_session_on)
    session_tat_[session] =
        i64(std::max(u64(session_tat_[session]), now) + bank.session_rate[session].interval);
  if (rate_account_on)
    account_tat_[account] = i64(std::max(u64(account_tat_[account]), now) + lim->rate_interval);
  Position &pos = positions_[pos_index];
  if (pos_alloc) {
    pos = Position();
    pos.valid = true;
    pos.account = account;
    pos.instrument = msg.instrument();
    pos_net_[pos_index] = 0;
  }
  (own_side == 0 ? pos.long_q : pos.short_q) += own_delta;
  credit_[account] += credit_delta;
  firm_ += credit_delta;
  if (kind == kKindNew) {
    pos.live++;
    int new_ptr;
    if (!free_list_.empty()) {
      new_ptr = free_list_.front();
      free_list_.pop_front();
    } else {
      new_ptr = never_used_++;
    }
    Record &r = records_[new_ptr];
    r = Record();
    r.live = true;
    r.created_grant = msg.grant_cycle;
    r.owner = msg.port;
    r.session = session;
    r.token = token;
    r.account = account;
    r.pos_set = pos_index / kPosWays;
    r.pos_way = pos_index % kPosWays;
    r.instrument = msg.instrument();
    r.side = side & 1;
    r.side_byte = side;
    r.order_type = order_type;
    r.qty = qty;
    r.price = price;
    r.notional_res = credit_new;
    bool second = bucket_count_[1][bucket1] < bucket_count_[0][bucket0];
    r.sub_table = second ? 1 : 0;
    r.bucket = second ? bucket1 : bucket0;
    bucket_count_[r.sub_table][r.bucket]++;
    index_[key(session, token)] = new_ptr;
    index_log_.push_back({serial_pos_, key(session, token), -1, new_ptr});
    r.port_slot = int(port_live_[msg.port].size());
    port_live_[msg.port].push_back(new_ptr);
    live_count_++;
    open_count_++;
    walker_on_accept(new_ptr);
  } else {
    rec->replace_pending = true;
    rec->new_qty = qty;
    rec->new_price = price;
    rec->new_notional_res = credit_new;
  }

  // no accepted order past an enabled limit
  if (mode == 0) {
    i64 own_after = own_side == 0 ? pos.long_q : pos.short_q;
    i64 limit = own_side == 0 ? lim->long_limit : lim->short_limit;
    if (own_after > limit || credit_[account] > lim->credit_limit || firm_ > bank.firm_limit) {
      char text[160];
      snprintf(text, sizeof text, "port %d message %llu accepted past a limit", msg.port,
               (unsigned long long)msg.seq);
      fail(text);
    }
  }
  record_credit();
}

// Fields that the record write of an op changes
static bool record_changed(const Record &a, const Record &b) {
  return a.live != b.live || a.closed != b.closed || a.session != b.session ||
         a.token != b.token || a.qty != b.qty || a.new_qty != b.new_qty ||
         a.notional_res != b.notional_res || a.new_notional_res != b.new_notional_res ||
         a.filled != b.filled || a.replace_pending != b.replace_pending ||
         a.cancel_pending != b.cancel_pending;
}

// REPORT EVALUATION
i64 Model::sat_sub(i64 word, i64 amount) {
  i128 result = i128(word) - i128(amount);
  if (result < i128(kWordMin)) {
    event_counts_[kEvtSaturation]++;
    return kWordMin;
  }
  return i64(result);
}

// Closing releases what the order still holds. The record stays until its answers are in.
void Model::close_order(int ptr) {
  Record &r = records_[ptr];
  if (r.closed) return;
  if (timing.trace)
    printf("model %lld: close token %x replace pending %d cancel pending %d\n", (long long)cycle_,
           r.token, r.replace_pending ? 1 : 0, r.cancel_pending ? 1 : 0);
  u32 top = r.replace_pending ? std::max(r.qty, r.new_qty) : r.qty;
  i64 leaves = top > r.filled ? i64(top) - i64(r.filled) : 0;
  i64 reserve = r.replace_pending ? std::max(r.notional_res, r.new_notional_res) : r.notional_res;
  int pos_index = r.pos_set * kPosWays + r.pos_way;
  Position &pos = positions_[pos_index];
  i64 &own = r.side == 0 ? pos.long_q : pos.short_q;
  own = sat_sub(own, leaves);
  credit_[r.account] -= reserve;
  firm_ -= reserve;
  pos.live--;
  r.qty = r.filled;
  r.notional_res = 0;
  r.new_qty = r.filled;
  r.new_notional_res = 0;
  r.closed = true;
  r.closed_grant = serial_grant_;
  open_count_--;
  event_counts_[kEvtOrderEnd]++;
  release_position(pos_index);
}

void Model::free_if_done(int ptr) {
  Record &r = records_[ptr];
  if (!r.closed || r.replace_pending || r.cancel_pending) return;
  if (walker_keep(ptr)) return;
  walker_on_free(ptr);
  bucket_count_[r.sub_table][r.bucket]--;
  index_.erase(key(r.session, r.token));
  index_log_.push_back({serial_pos_, key(r.session, r.token), ptr, -1});
  auto &list = port_live_[r.owner];
  int slot = r.port_slot;
  list[slot] = list.back();
  records_[list[slot]].port_slot = slot;
  list.pop_back();
  free_list_.push_back(ptr);
  r.live = false;
  live_count_--;
}

void Model::release_position(int pos_index) {
  Position &pos = positions_[pos_index];
  if (pos.valid && pos.live == 0 && pos.long_q == 0 && pos.short_q == 0) {
    pos.valid = false;
    event_counts_[kEvtPositionFree]++;
  }
}

void Model::evaluate_report(Report &rpt) {
  serial_grant_ = rpt.place_cycle;
  int session;
  u32 token;
  int type;
  int rejected_type = 0;
  if (rpt.release) {
    session = rpt.release_session;
    token = rpt.release_token;
    type = 0x14;
    rejected_type = rpt.release_kind;
    serial_type_ = type;
    event_counts_[kEvtRelease]++;
  } else {
    session = rpt.port;
    token = rpt.token();
    type = rpt.type();
    rejected_type = rpt.rejected_type();
    serial_type_ = type;
    static const int events[5] = {kEvtFill, kEvtCancelAck, kEvtReplaceAck, kEvtExchReject,
                                  kEvtUnsolCancel};
    event_counts_[events[type - 0x11]]++;
  }
  int ptr = find_record(session, token);

  // A new order granted just before the report is not yet visible to it.
  if (ptr >= 0 && records_[ptr].created_grant >= rpt.place_cycle - timing.report_blind) ptr = -1;
  if (timing.trace)
    printf("model %lld: report port %d type %x rejected %d token %x qty %u live %d\n",
           (long long)cycle_, rpt.port, type, rejected_type, token,
           rpt.release ? 0u : rpt.fill_qty(), ptr >= 0 ? 1 : 0);
  if (ptr < 0) {
    event_counts_[kEvtUnknownToken]++;
    return;
  }
  Record &r = records_[ptr];
  int pos_index = r.pos_set * kPosWays + r.pos_way;
  Position &pos = positions_[pos_index];
  i64 &own = r.side == 0 ? pos.long_q : pos.short_q;
  i64 &other = r.side == 0 ? pos.short_q : pos.long_q;
  auto leaves = [&]() -> i64 {
    u32 top = r.replace_pending ? std::max(r.qty, r.new_qty) : r.qty;
    return top > r.filled ? i64(top) - i64(r.filled) : 0;
  };
  auto reserve = [&]() -> i64 {
    return r.replace_pending ? std::max(r.notional_res, r.new_notional_res) : r.notional_res;
  };

  // Settle a pending replace to one set of terms. A closed order has both terms at (F, 0).
  auto settle = [&](bool to_new) {
    i64 leaves_before = leaves();
    i64 reserve_before = reserve();
    if (to_new) {
      r.qty = r.new_qty;
      r.price = r.new_price;
      r.notional_res = r.new_notional_res;
    }
    r.replace_pending = false;
    if (!r.closed) {
      i64 leaves_after = leaves();
      own = sat_sub(own, leaves_before - leaves_after);
      credit_[r.account] -= reserve_before - r.notional_res;
      firm_ -= reserve_before - r.notional_res;
      if (r.qty <= r.filled) close_order(ptr);
    }
  };

  switch (type) {
    case 0x11: {
      i64 open = leaves();
      u32 fill = rpt.fill_qty();
      i64 effective = std::min<i64>(fill, open);
      if (fill > open) event_counts_[kEvtOverfill]++;
      r.filled += u32(effective);
      other = sat_sub(other, effective);
      if (effective != 0) pos_net_[pos_index] += r.side == 0 ? effective : -effective;
      if (!r.closed && leaves() == 0) close_order(ptr);
      break;
    }
    case 0x12:
      r.cancel_pending = false;
      r.walker_doubt = false;
      close_order(ptr);
      break;
    case 0x15:
      close_order(ptr);
      break;
    case 0x13:
      if (!r.replace_pending)
        event_counts_[kEvtUnexpected]++;
      else
        settle(true);
      break;
    case 0x14:
      if (rejected_type == 1) {
        close_order(ptr);
      } else if (rejected_type == 2) {
        if (!r.replace_pending)
          event_counts_[kEvtUnexpected]++;
        else
          settle(false);
      } else {
        if (!r.cancel_pending) {
          event_counts_[kEvtUnexpected]++;
        } else {
          r.cancel_pending = false;
          walker_on_cancel_reject(ptr);
        }
      }
      break;
    default:
      break;
  }
  free_if_done(ptr);
}

// LATE ABORT
// The testbench reports the cycle in which a message's last beat is first valid on its lane. For a
// cut message that is the cycle after the cut beat was loaded.
void Model::last_beat_valid(int port, u64 seq, i64 cycle) {
  for (auto &list : forward_) {
    for (auto &msg : list) {
      if (msg->port == port && msg->seq == seq && msg->late_fault) {
        fail("cut message seen on its lane before the model expects it");
        return;
      }
    }
  }
  for (auto &msg : cuts_) {
    if (msg->port == port && msg->seq == seq && msg->cut_cycle < 0) msg->cut_cycle = cycle - 1;
  }
}

// VERDICT OUTPUT
void Model::push_verdict(StratMsg &msg) {
  u64 time = time_;
  if (!audit_any_ || time - audit_last_time_ >= 65536) {
    OutMsg base;
    base.beats.push_back((time & 0xFFFF) | (u64(3) << 16));
    base.beats.push_back(time);
    base.push_cycle = cycle_;
    audit_fifo_.push_back(base);
  }
  audit_any_ = true;
  audit_last_time_ = time;
  int session = msg.session();
  u64 beat0 = (time & 0xFFFF) | (u64(msg.port & 7) << 18) | (u64(session & 7) << 21) |
              (u64(msg.audit_reason & 0x3F) << 24) | (u64(msg.kind() & 3) << 30) |
              (u64(msg.token()) << 32);
  OutMsg record;
  record.push_cycle = cycle_;
  if (msg.reason == kFailClosed) {
    record.beats.push_back(beat0 | (u64(2) << 16));
  } else {
    record.beats.push_back(beat0 | (u64(1) << 16));
    record.beats.push_back((msg.credit_used & 0x7FFFFFFFFFFFFFFFull) |
                           (msg.accept ? 0x8000000000000000ull : 0));
  }
  audit_fifo_.push_back(record);
  reject_counts_[msg.accept ? 0 : msg.reason]++;
  if (msg.accept && msg.audit_reason) reject_counts_[msg.audit_reason]++;

  if (!msg.accept) {
    OutMsg out;
    out.beats.push_back(u64(0x04) | (u64(session & 0xFF) << 8) | (u64(msg.reason & 0x3F) << 16) |
                        (u64(msg.type() & 0xFF) << 24) | (u64(msg.token()) << 32));
    out.beats.push_back(time);
    out.push_cycle = cycle_;
    rej_fifo_[msg.port].push_back(out);
  }

  // The fork is kept only while the two branches disagree on this verdict.
  if (fork_holds(msg.port, msg.seq)) {
    if (!msg.walker_fork || !fork_->fork_evaluated_) {
      fork_drop("the new order never met its record in doubt");
      msg.walker_alt = false;
    } else {
      msg.alt_reason = fork_->fork_reason_;
      msg.alt_audit_reason = fork_->fork_audit_reason_;
      msg.alt_credit = fork_->fork_credit_;
      if (fork_->fork_accept_ == msg.accept && msg.alt_audit_reason == msg.audit_reason &&
          msg.alt_credit == msg.credit_used)
        fork_drop("both branches give the same verdict");
    }
  }
  if (msg.walker_alt) {
    bool alt_accept = msg.walker_fork && fork_ && fork_->fork_accept_;
    u64 alt0 = (beat0 & ~(u64(0x3F) << 24)) | (u64(msg.alt_audit_reason & 0x3F) << 24) |
               (u64(1) << 16);
    u64 alt1 = (msg.alt_credit & 0x7FFFFFFFFFFFFFFFull) | (alt_accept ? 0x8000000000000000ull : 0);
    u64 reject0 = u64(0x04) | (u64(session & 0xFF) << 8) | (u64(msg.type() & 0xFF) << 24) |
                  (u64(msg.token()) << 32);
    if (msg.reason != kFailClosed && (alt0 != record.beats[0] || alt1 != record.beats[1])) {
      walker_doubt_msgs.push_back({msg.port, msg.seq, session, msg.token(), record.beats[0], alt0,
                                   alt1, msg.accept ? 0 : reject0 | (u64(msg.reason & 0x3F) << 16),
                                   alt_accept ? 0 : reject0 | (u64(msg.alt_reason & 0x3F) << 16)});
      walker_doubt_reasons_[{msg.port, msg.seq}] = {msg.reason, msg.alt_reason};
    }
  }

  VerdictInfo info;
  info.port = msg.port;
  info.seq = msg.seq;
  info.kind = msg.kind();
  info.reason = msg.audit_reason;
  info.accept = msg.accept;
  info.header_cycle = msg.header_cycle;
  info.first_cycle = msg.first_cycle;
  info.grant_cycle = msg.grant_cycle;
  info.verdict_cycle = msg.verdict_cycle;
  info.waited = msg.waited;
  info.token = msg.token();
  if (msg.session() >= kSessions) info.drop_beats = -1;
  else if (!msg.forwarded && !msg.tail_discarded) info.drop_beats = int(msg.beats.size());
  verdicts.push_back(info);
  msg.verdict_given = true;
}

void Model::emit_egress(StratMsg &msg) {
  EgressExpect e;
  e.port = msg.port;
  e.lane = msg.session();
  e.seq = msg.seq;
  e.beats.assign(msg.beats.begin(), msg.beats.begin() + msg.cut_beats);
  e.accepted = msg.accept;
  e.late_fault = msg.late_fault;
  e.stalled = msg.stalled;
  e.abort = msg.late_fault || !msg.accept || msg.framing != kAccept;
  e.first_in = msg.first_cycle;
  e.header_cycle = msg.header_cycle;
  e.grant_cycle = msg.grant_cycle;
  e.verdict_cycle = msg.verdict_cycle;
  e.waited = msg.waited;
  egress.push_back(e);
}

// A message is expected on its lane once it is granted, complete, and either has its verdict or was
// cut, which sends it without waiting. Each port keeps its order on every lane.
void Model::emit_ready() {
  for (int port = 0; port < kPorts; port++) {
    bool lane_blocked[kSessions] = {};
    auto &list = forward_[port];
    for (auto it = list.begin(); it != list.end();) {
      StratMsg &msg = **it;
      int lane = msg.session();
      bool ready = msg.granted && msg.complete && (msg.verdict_given || msg.late_fault);
      if (ready && !lane_blocked[lane]) {
        emit_egress(msg);
        if (msg.late_fault) cuts_.push_back(*it);
        it = list.erase(it);
      } else {
        lane_blocked[lane] = true;
        ++it;
      }
    }
  }
}


// CYCLE
void Model::step(i64 cycle, u64 time, u32 rej_tready, bool aud_tready, bool kill_global_pin,
                 u32 kill_session_pins) {
  cycle_ = cycle;
  time_ = time;
  if (!started_) {
    writes_.clear();
    return;
  }
  walker_fork_open(cycle);
  ring_cycle(cycle);

  // grants
  releases_at_start_ = releases_.size();
  if (is_even(cycle)) {
    // A commit written while a copy runs waits for it, so commits written during one copy flip
    // the bank once. The copy itself is taken at once, since software cannot reach the shadow
    // bank before it is done.
    if (commit_pending_ && cycle > copy_done_) {
      int entries = std::max(sizes_.accounts, timing.copy_min_entries);
      active_ ^= 1;
      bank_[active_ ^ 1] = bank_[active_];
      active_bank_ = std::make_shared<const Bank>(bank_[active_]);
      commit_pending_ = false;
      copy_done_ = cycle + timing.copy_start + 2 * entries + timing.copy_tail;
    }
    order_grant(cycle);
  } else {
    report_grant(cycle);
  }
  late_abort(cycle);
  abort_rejects(cycle);

  // serialization point
  serial_pos_ = cycle - timing.eval_offset;
  const Op *serial_op = nullptr;
  for (Op &op : inflight_) {
    if (op.eval != cycle) continue;
    serial_op = &op;

    // records the op may write, kept for readbacks of earlier positions
    int session = op.is_order ? op.msg->session()
                              : (op.rpt->release ? op.rpt->release_session : op.rpt->port);
    u32 token = op.is_order ? op.msg->token()
                            : (op.rpt->release ? op.rpt->release_token : op.rpt->token());
    int ptr = find_record(session, token);
    if (op.is_order && op.msg->kind() == kKindNew)
      ptr = !free_list_.empty() ? free_list_.front()
                                : (never_used_ < sizes_.records ? never_used_ : -1);
    Record before = ptr >= 0 ? records_[ptr] : Record();

    if (op.is_order) {
      op.msg->fail_closed = audit_level() >= int(audit_high_);
      evaluate_order(*op.msg);
    } else if (op.rpt->replayed_grant != op.grant - timing.report_lookup) {
      evaluate_report(*op.rpt);
    }
    if (ptr >= 0 && record_changed(before, records_[ptr]))
      record_log_.push_back({serial_pos_, ptr, before});
  }
  readback_position(serial_pos_, serial_op);
  while (!record_log_.empty() && record_log_.front().position < serial_pos_ - 32)
    record_log_.pop_front();
  while (!index_log_.empty() && index_log_.front().position < serial_pos_ - 32)
    index_log_.pop_front();

  // output streams
  for (int port = 0; port < kPorts; port++) {
    rej_valid[port] = false;
    rej_loose[port] = false;
    auto &fifo = rej_fifo_[port];
    if (fifo.empty() || fifo.front().push_cycle > cycle - 1) continue;
    rej_valid[port] = true;
    if (rej_beat_[port] == 0 && fifo.front().valid_cycle == 0) {
      fifo.front().valid_cycle = cycle;
      rej_out[port].push_back(fifo.front());
    }
    rej_data[port] = fifo.front().beats[rej_beat_[port]];
    rej_last[port] = rej_beat_[port] == 1;
    rej_loose[port] = fifo.front().loose_time;
    if ((rej_tready >> port) & 1) {
      if (++rej_beat_[port] == 2) {
        fifo.pop_front();
        rej_beat_[port] = 0;
      }
    }
  }
  aud_valid = false;
  if (!audit_fifo_.empty() && audit_fifo_.front().push_cycle <= cycle - 1) {
    OutMsg &head = audit_fifo_.front();
    aud_valid = true;
    if (audit_beat_ == 0 && head.valid_cycle == 0) {
      head.valid_cycle = cycle;
      aud_out.push_back(head);
    }
    aud_data = head.beats[audit_beat_];
    aud_last = audit_beat_ + 1 == int(head.beats.size());
    if (aud_tready) {
      if (++audit_beat_ == int(head.beats.size())) {
        audit_fifo_.pop_front();
        audit_beat_ = 0;
      }
    }
  }

  // verdicts at V
  while (!inflight_.empty() && inflight_.front().verdict <= cycle) {
    Op op = inflight_.front();
    if (op.verdict == cycle && op.is_order) push_verdict(*op.msg);
    inflight_.pop_front();
  }
  emit_ready();

  // register writes, table mode writes and pins of this cycle
  while (!mode_writes_.empty() && mode_writes_.front().cycle <= cycle) {
    const ModeCommand &command = mode_writes_.front();
    mode_log_.push_back({cycle, command.account, mode_[command.account]});
    mode_[command.account] = command.mode;
    kill_epoch_++;
    mode_writes_.pop_front();
  }
  shadow_drain();
  for (auto &write : writes_) apply_write(write.first, write.second);
  writes_.clear();
  if (pin_history_.empty() || pin_history_.back().first != kill_global_pin ||
      pin_history_.back().second != (kill_session_pins & 0xFF))
    kill_epoch_++;
  pin_history_.push_back({kill_global_pin, kill_session_pins & 0xFF});
  walker_scan();
  while (!mode_log_.empty() && mode_log_.front().cycle < cycle - 64) mode_log_.pop_front();
  while (pin_history_.size() > 8) pin_history_.pop_front();
  if (fork_) fork_->step(cycle, time, rej_tready, aud_tready, kill_global_pin, kill_session_pins);
}

// QUERIES
bool Model::idle() const {
  for (int p = 0; p < kPorts; p++) {
    if (rx_[p] || !staged_[p].empty() || !rpt_rx_[p].empty() || !rpt_staged_[p].empty() ||
        !rej_fifo_[p].empty() || !forward_[p].empty())
      return false;
  }
  for (int p = 0; p < kPorts; p++)
    if (!aborts_[p].empty()) return false;
  return inflight_.empty() && cuts_.empty() && releases_.empty() && audit_fifo_.empty() &&
         writes_.empty() && shadow_cmds_.empty() && host_cmds_.empty() && feed_reg_.empty() &&
         feed_writes_.empty() && ref_rx_.empty();
}

int Model::live_token(int port, u32 pick, u32 *token, int *session, int *side, u32 *instrument,
                      u32 *qty, u32 *filled, int *pending) const {
  const auto &list = port_live_[port];
  if (list.empty()) return 0;
  const Record &r = records_[list[pick % list.size()]];
  *token = r.token;
  *session = r.session;
  *side = r.side_byte;
  *instrument = r.instrument;
  *qty = r.replace_pending ? std::max(r.qty, r.new_qty) : r.qty;
  *filled = r.filled;
  *pending = (r.replace_pending ? 1 : 0) | (r.cancel_pending ? 2 : 0) | (r.closed ? 4 : 0);
  return 1;
}

// A live order of the port on one session, searched from a random start
int Model::live_token_on(int port, int session, u32 pick, u32 *token, int *side, u32 *instrument,
                         u32 *qty, u32 *filled, int *pending) const {
  const auto &list = port_live_[port];
  if (list.empty()) return 0;
  for (size_t n = 0; n < list.size(); n++) {
    const Record &r = records_[list[(pick + n) % list.size()]];
    if (r.session != session) continue;
    int found_session;
    return live_token(port, u32((pick + n) % list.size()), token, &found_session, side, instrument,
                      qty, filled, pending);
  }
  return 0;
}

std::string Model::check_invariants() const {
  std::vector<i128> credit(sizes_.accounts, 0);
  std::vector<i128> open_buy(positions_.size(), 0);
  std::vector<i128> open_sell(positions_.size(), 0);
  std::vector<int> live(positions_.size(), 0);
  int live_total = 0;
  char text[256];
  int used_total = 0;
  for (const Record &r : records_) {
    if (!r.live) continue;
    used_total++;
    if (r.closed) {
      if (!r.replace_pending && !r.cancel_pending) return "closed record kept with nothing pending";
      continue;
    }
    live_total++;
    u32 top = r.replace_pending ? std::max(r.qty, r.new_qty) : r.qty;
    i64 leaves = top > r.filled ? i64(top) - i64(r.filled) : 0;
    credit[r.account] += r.replace_pending ? std::max(r.notional_res, r.new_notional_res)
                                           : r.notional_res;
    int index = r.pos_set * kPosWays + r.pos_way;
    (r.side == 0 ? open_buy : open_sell)[index] += leaves;
    live[index]++;
  }
  i128 firm = 0;
  for (int a = 0; a < sizes_.accounts; a++) {
    firm += credit_[a];
    if (credit[a] != credit_[a]) {
      snprintf(text, sizeof text, "account %d credit used %lld, sum over live orders %lld", a,
               (long long)credit_[a], (long long)credit[a]);
      return text;
    }
  }
  if (firm != firm_) return "firm used differs from the sum over accounts";
  if (live_total != open_count_) return "open order count differs from the open records";
  if (used_total != live_count_) return "records in use differ from the live and closed records";
  for (size_t i = 0; i < positions_.size(); i++) {
    const Position &pos = positions_[i];
    if (!pos.valid) {
      if (live[i]) return "live order on a free position";
      continue;
    }
    if (pos.live != live[i] || pos.long_q != pos_net_[i] + open_buy[i] ||
        pos.short_q != open_sell[i] - pos_net_[i]) {
      snprintf(text, sizeof text,
               "position %zu long %lld short %lld live %d, from orders and fills %lld %lld %d", i,
               (long long)pos.long_q, (long long)pos.short_q, pos.live,
               (long long)(pos_net_[i] + open_buy[i]), (long long)(open_sell[i] - pos_net_[i]),
               live[i]);
      return text;
    }
  }
  return "";
}

}  // namespace lpw
