#include <algorithm>
#include <cstdio>

#include "lpw_model.h"

namespace lpw {

constexpr int kTblSessionSt = 13;

void Model::ring_reset() {
  host_cmds_.clear();
  ref_rx_.clear();
  ref_beats_now_.clear();
  feed_reg_.clear();
  feed_writes_.clear();
  table_log_.clear();
  readback_wait_ = false;
  readbacks.clear();
  readback_armed_ = false;
  readback_from_ = 0;
  readback_position_from_ = 0;
  readback_read_from_ = 0;
  record_reads_.clear();
  index_log_.clear();
  record_log_.clear();
  serial_pos_ = 0;
  readback_count_ = 0;
  readback_skips_ = 0;
  feed_applied_ = 0;
  ref_ready = false;
}

// FEED PORT
void Model::ref_beat(i64 cycle, u64 data, bool last) {
  (void)cycle;
  if (!started_) {
    fail("reference price beat accepted before the init sweep ended");
    return;
  }
  ref_beats_now_.push_back({data, last});
}

// HOST COMMANDS OF THE INSTRUMENT TABLES
// Returns 1 when the command belongs to the instrument tables, which apply it in report cycles.
bool Model::host_command(u32 command) {
  if (command != 1 && command != 2) return false;
  int table = int(tbl_sel_);
  if (table == kTblAccountSt || table == kTblPosition || table == kTblRecord ||
      table == kTblFirmSt || table == kTblSessionSt) {
    readback_wait_ = true;
    readback_from_ = is_even(cycle_ + 2) ? cycle_ + 2 : cycle_ + 3;
    readback_count_ = 0;
    readback_armed_ = false;
    if (command == 1) {
      readback_open_ = TableRead();
      readback_open_.table = table;
      readback_open_.index = tbl_index_;
      readback_armed_ = true;
      readback_position_from_ = cycle_ + timing.table_arrival - timing.state_read;
      readback_read_from_ = cycle_ + timing.table_arrival;
      record_reads_.clear();
    }
    return false;
  }
  if (table != kTblInstrument && table != kTblRefPrice && table != kTblMoveInst) return false;
  u32 slots = u32(inst_.size());
  bool error = tbl_index_ >= slots;
  if (table == kTblMoveInst) error = error || command == 1 || tbl_data_[0] >= slots;
  if (error) return true;
  HostCmd cmd;
  cmd.written = cycle_;
  cmd.table = table;
  cmd.write = command == 2;
  cmd.index = tbl_index_;
  std::copy(tbl_data_, tbl_data_ + kTblWords, cmd.data);
  host_cmds_.push_back(cmd);
  return true;
}

bool Model::host_busy(i64 cycle) const {
  for (const HostCmd &cmd : host_cmds_) {
    if (cycle >= cmd.written + 2 && (cmd.end < 0 || cycle <= cmd.end)) return true;
  }
  return false;
}

void Model::set_slot(int slot, const InstEntry &entry, const RefPrice &price) {
  TableLog log;
  log.cycle = cycle_;
  log.slot = slot;
  log.entry = inst_[slot];
  log.price = refprice_[slot];
  table_log_.push_back(log);
  inst_[slot] = entry;
  refprice_[slot] = price;
}

// A host write lands through the register decode of the table, with the old entry kept in the log.
void Model::host_write(const HostCmd &cmd) {
  int slot = int(cmd.index);
  InstEntry entry = inst_[slot];
  RefPrice price = refprice_[slot];
  u32 sel = tbl_sel_;
  u32 index = tbl_index_;
  u32 data[kTblWords];
  std::copy(tbl_data_, tbl_data_ + kTblWords, data);
  tbl_sel_ = u32(cmd.table);
  tbl_index_ = cmd.index;
  std::copy(cmd.data, cmd.data + kTblWords, tbl_data_);
  table_write();
  tbl_sel_ = sel;
  tbl_index_ = index;
  std::copy(data, data + kTblWords, tbl_data_);
  InstEntry new_entry = inst_[slot];
  RefPrice new_price = refprice_[slot];
  inst_[slot] = entry;
  refprice_[slot] = price;
  set_slot(slot, new_entry, new_price);
}

// Instrument lookup as an order reading in the given cycle sees it: every write of an earlier cycle.
int Model::lookup_instrument_at(u32 instrument, i64 cycle, InstEntry *entry,
                                RefPrice *price) const {
  u32 hash = inst_hash(instrument);
  u32 mask = u32(sizes_.inst_buckets - 1);
  u32 bucket[2] = {hash & 0xFFF & mask, (hash >> 16) & 0xFFF & mask};
  for (int way = 0; way < 2; way++) {
    for (int slot = 0; slot < kInstSlots; slot++) {
      int index = int(way * sizes_.inst_buckets * kInstSlots + bucket[way] * kInstSlots + slot);
      InstEntry e = inst_[index];
      RefPrice p = refprice_[index];
      for (auto it = table_log_.rbegin(); it != table_log_.rend() && it->cycle >= cycle; ++it) {
        if (it->slot != index) continue;
        e = it->entry;
        p = it->price;
      }
      if (e.valid && e.instrument == instrument) {
        *entry = e;
        *price = p;
        return index;
      }
    }
  }
  return -1;
}

// READBACK SLOT
// The arbiter only bounds a readback: after four granted even cycles it leaves the fifth empty.
bool Model::readback_skip(i64 cycle) {
  if (!readback_wait_ || cycle < readback_from_) return false;
  if (readback_count_ < timing.readback_grants) return false;
  readback_wait_ = false;
  readback_skips_++;
  if (timing.trace) printf("model %lld: order slot left empty for a readback\n", (long long)cycle);
  return true;
}

void Model::readback_grant(i64 cycle, bool granted) {
  if (!readback_wait_ || cycle < readback_from_) return;
  if (granted)
    readback_count_++;
  else
    readback_wait_ = false;
}

// READBACK POSITION
// An exposure or rate readback takes the first order position from its start without a granted
// order. Report positions are never taken, because the serializer requests a report's state
// before it is known whether the report is live. A record readback reads in the first cycle in which no op reads the record
// RAM, and sees the record RAM and the walker view as the ops some positions ahead left them.
void Model::readback_position(i64 position, const Op *op) {
  if (!readback_armed_) return;
  if (readback_open_.table == kTblRecord) {
    record_readback(position, op);
    return;
  }
  if (position < readback_position_from_ || !is_even(position) || op) return;
  readback_open_.cycle = position - 1;
  table_words(readback_open_);
  std::copy(readback_open_.words, readback_open_.words + kTblWords, tbl_data_);
  if (timing.trace)
    printf("model %lld: readback of table %d index %u at position %lld\n", (long long)cycle_,
           readback_open_.table, readback_open_.index, (long long)position);
  readbacks.push_back(readback_open_);
  if (readbacks.size() > 256) readbacks.pop_front();
  readback_armed_ = false;
}

// An order reads its record in its lookup start + 4 and a report, whose lookup starts two cycles
// before its report cycle, in its report cycle + 2. The read cycles of orders and reports
// interleave, so each one waits until every earlier cycle is known.
void Model::record_readback(i64 position, const Op *op) {
  i64 start = is_even(position) ? position : position - timing.report_lookup;
  i64 read = start + timing.record_lookup_read;
  if (read >= readback_read_from_) record_reads_[read] = op && record_port_used(position, *op);

  for (auto it = record_reads_.find(readback_read_from_); it != record_reads_.end();
       it = record_reads_.find(readback_read_from_)) {
    bool used = it->second;
    record_reads_.erase(it);
    if (used) {
      readback_read_from_++;
      continue;
    }
    i64 cycle = readback_read_from_;
    int ptr = int(readback_open_.index);
    readback_open_.cycle = cycle - timing.record_write - 1;
    if (u32(ptr) < records_.size())
      record_words(readback_open_, record_at(ptr, cycle - timing.record_write - 1),
                   record_at(ptr, cycle - timing.walker_view_write));
    else
      table_words(readback_open_);
    std::copy(readback_open_.words, readback_open_.words + kTblWords, tbl_data_);
    if (timing.trace)
      printf("model %lld: record readback of %u reads in %lld\n", (long long)cycle_,
             readback_open_.index, (long long)cycle);
    readbacks.push_back(readback_open_);
    if (readbacks.size() > 256) readbacks.pop_front();
    readback_armed_ = false;
    record_reads_.clear();
    return;
  }
}

// A cancel, replace or report reads its record when its key was live in the index as the ops
// up to its lookup start - 11 left it and no op from there to its read wrote the record, which
// it then takes forwarded.
bool Model::record_port_used(i64 position, const Op &op) const {
  int session;
  u32 token;
  i64 start = position;
  if (op.is_order) {
    int kind = op.msg->kind();
    if (kind != kKindCancel && kind != kKindReplace) return false;
    session = op.msg->session();
    token = op.msg->token();
  } else {
    if (op.rpt->replayed_grant == op.grant - timing.report_lookup) return false;
    session = op.rpt->release ? op.rpt->release_session : op.rpt->port;
    token = op.rpt->release ? op.rpt->release_token : op.rpt->token();
    start = position - timing.report_lookup;
  }
  i64 indexed = start - timing.record_write - 1;
  int ptr = index_at(key(session, token), indexed);
  if (ptr < 0) return false;
  for (const RecordLog &entry : record_log_) {
    if (entry.ptr == ptr && entry.position > indexed &&
        entry.position < start + timing.record_lookup_read - timing.record_write)
      return false;
  }
  return true;
}

// Record pointer of a key as the ops up to a position left the index
int Model::index_at(u64 entry_key, i64 position) const {
  auto found = index_.find(entry_key);
  int ptr = found == index_.end() ? -1 : found->second;
  for (auto it = index_log_.rbegin(); it != index_log_.rend() && it->position > position; ++it)
    if (it->entry_key == entry_key) ptr = it->before;
  return ptr;
}

// A record as the ops up to a position left it
Record Model::record_at(int ptr, i64 position) const {
  Record record = records_[ptr];
  for (auto it = record_log_.rbegin(); it != record_log_.rend() && it->position > position; ++it)
    if (it->ptr == ptr) record = it->before;
  return record;
}

// FEED AND HOST STEPS OF ONE CYCLE
void Model::ring_cycle(i64 cycle) {
  bool odd = !is_even(cycle);

  // model states of the wait, to place a readback that differs
  if (readback_armed_) {
    TableRead earlier = readback_open_;
    table_words(earlier);
    readback_open_.history.push_back(
        {cycle - 1 - timing.eval_offset, std::vector<u32>(earlier.words, earlier.words + kTblWords)});
  }

  // first step of a host command, in an odd cycle without a feed price write and not two
  // cycles after a feed lookup
  for (HostCmd &cmd : host_cmds_) {
    if (cmd.first_step >= 0 || cycle < cmd.written + 2) continue;
    i64 step = is_even(cmd.written + 2) ? cmd.written + 3 : cmd.written + 2;
    for (bool clash = true; clash;) {
      clash = false;
      for (const FeedWrite &w : feed_writes_) {
        clash = clash || (w.cycle == step && w.slot >= 0) ||
                w.cycle - timing.feed_write == step - 2;
      }
      if (clash) step += 2;
    }
    cmd.first_step = step;
    if (cmd.table != kTblMoveInst)
      cmd.end = step + (cmd.write ? 1 : 3);
    else
      cmd.end = step + (cmd.data[0] == cmd.index ? 5 : 7);
  }
  bool busy = host_busy(cycle);

  // lookup of the waiting update
  bool was_empty = feed_reg_.empty();
  bool looked_up = false;
  if (odd && !busy && !feed_reg_.empty() && feed_reg_.front().enter <= cycle) {
    FeedUpdate update = feed_reg_.front();
    feed_reg_.pop_front();
    FeedWrite w;
    w.cycle = cycle + timing.feed_write;
    w.slot = lookup_instrument(update.instrument);
    w.price = update.price;
    feed_writes_.push_back(w);
    looked_up = true;
    if (timing.trace)
      printf("model %lld: feed lookup instrument %u slot %d price %lld\n", (long long)cycle,
             update.instrument, w.slot, (long long)update.price);
  }
  ref_ready = !busy && (was_empty || looked_up);

  // beats of this cycle
  for (auto &beat : ref_beats_now_) {
    if (!ref_ready) fail("reference price beat accepted while tready should be low");
    ref_rx_.push_back(beat.first);
    if (!beat.second) continue;
    bool good = ref_rx_.size() == 2 && (ref_rx_[0] & 0xFF) == 0x21;
    if (good) {
      FeedUpdate update;
      update.instrument = u32(ref_rx_[0] >> 32);
      update.price = i64(ref_rx_[1]);
      update.enter = cycle + 1;
      feed_reg_.push_back(update);
    } else {
      event_counts_[kEvtMalformedFeed]++;
    }
    ref_rx_.clear();
  }
  ref_beats_now_.clear();

  // feed price writes
  while (!feed_writes_.empty() && feed_writes_.front().cycle <= cycle) {
    FeedWrite w = feed_writes_.front();
    feed_writes_.pop_front();
    if (w.slot < 0) {
      event_counts_[kEvtFeedUnknown]++;
      continue;
    }
    RefPrice price;
    price.valid = true;
    price.price = w.price;
    set_slot(w.slot, inst_[w.slot], price);
    feed_applied_++;
  }

  // host steps
  for (HostCmd &cmd : host_cmds_) {
    if (cmd.first_step < 0) continue;
    int index = int(cmd.index);
    if (cycle == cmd.first_step && cmd.write && cmd.table != kTblMoveInst) {
      host_write(cmd);
    } else if (cycle == cmd.first_step && !cmd.write) {
      TableRead read;
      read.table = cmd.table;
      read.index = cmd.index;
      table_words(read);
      std::copy(read.words, read.words + kTblWords, tbl_data_);
    } else if (cmd.table == kTblMoveInst) {
      int dest = int(cmd.data[0]);
      if (cycle == cmd.first_step) {
        cmd.move_entry = inst_[index];
        cmd.move_price = refprice_[index];
      } else if (cycle == cmd.first_step + 4) {
        set_slot(dest, cmd.move_entry, cmd.move_price);
      } else if (cycle == cmd.first_step + 6 && dest != index) {
        set_slot(index, InstEntry(), RefPrice());
      }
    }
  }
  while (!host_cmds_.empty() && host_cmds_.front().end >= 0 && host_cmds_.front().end < cycle)
    host_cmds_.pop_front();
  while (!table_log_.empty() && table_log_.front().cycle < cycle - 64) table_log_.pop_front();
}

// TABLE AND REGISTER VIEWS
namespace {

void put(Model::TableRead &read, int low, int width, u64 value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    read.mask[bit / 32] |= u32(1) << (bit % 32);
    if ((value >> i) & 1) read.words[bit / 32] |= u32(1) << (bit % 32);
  }
}

}  // namespace

// Words of a table entry as the control port returns them, with the bits the specification
// defines set in the mask. A table that is not readable leaves the mask empty.
void Model::table_words(TableRead &read) const {
  for (int w = 0; w < kTblWords; w++) {
    read.words[w] = 0;
    read.mask[w] = 0;
  }
  read.specified = true;
  u32 index = read.index;
  const Bank &shadow = bank_[active_ ^ 1];
  switch (read.table) {
    case kTblInstrument:
      if (index < inst_.size()) {
        const InstEntry &e = inst_[index];
        put(read, 0, 32, e.instrument);
        put(read, 32, 1, e.valid);
        put(read, 33, 1, e.restricted);
        put(read, 34, 2, u64(e.collar_mode));
        put(read, 36, 5, u64(e.lot_shift));
        put(read, 48, 16, e.collar_frac);
        put(read, 64, 32, e.lot_inv);
        put(read, 96, 32, e.lot_max);
        put(read, 128, 32, e.collar_ticks);
      }
      break;
    case kTblRefPrice:
      if (index < refprice_.size()) {
        put(read, 0, 64, u64(refprice_[index].price));
        put(read, 64, 1, refprice_[index].valid);
      }
      break;
    case kTblSessionCfg:
      if (index < u32(kPorts * kSessions)) {
        put(read, 0, 9, u64(shadow.session_cfg[index].account));
        put(read, 9, 1, shadow.session_cfg[index].enable);
      }
      break;
    case kTblAccountLim:
      if (index < u32(sizes_.accounts)) {
        const AccountLimits &l = shadow.limits[index];
        put(read, 0, 64, u64(l.credit_limit));
        put(read, 64, 64, u64(l.long_limit));
        put(read, 128, 64, u64(l.short_limit));
        put(read, 192, 64, u64(l.max_notional));
        put(read, 256, 64, u64(l.min_notional));
        put(read, 320, 32, l.max_qty);
        put(read, 352, 1, l.buy_allow);
        put(read, 353, 1, l.sell_allow);
        put(read, 360, 8, l.type_allow);
        put(read, 384, 32, l.rate_interval);
        put(read, 416, 32, l.rate_burst);
      }
      break;
    case kTblSessionRate:
      if (index < u32(kSessions)) {
        put(read, 0, 32, shadow.session_rate[index].interval);
        put(read, 32, 32, shadow.session_rate[index].burst);
      }
      break;
    case kTblFirmLim:
      if (index == 0) put(read, 0, 64, u64(shadow.firm_limit));
      break;
    case kTblMode:
      if (index < u32(sizes_.accounts)) put(read, 0, 2, u64(mode_[index]));
      break;
    case kTblAccountSt:
      if (index < u32(sizes_.accounts)) {
        put(read, 0, 64, u64(credit_[index]));
        put(read, 64, 64, u64(account_tat_[index]));
      }
      break;
    case kTblFirmSt:
      if (index == 0) put(read, 0, 64, u64(firm_));
      break;
    case kTblSessionSt:
      if (index < u32(kSessions)) put(read, 0, 64, u64(session_tat_[index]));
      break;
    case kTblPosition:
      if (index < positions_.size()) {
        const Position &pos = positions_[index];
        put(read, 0, 64, pos.valid ? u64(pos.long_q) : 0);
        put(read, 64, 64, pos.valid ? u64(pos.short_q) : 0);
        put(read, 128, 16, pos.valid ? u64(pos.live) : 0);
        put(read, 224, 1, pos.valid);
        put(read, 160, 32, pos.valid ? pos.instrument : 0);
        put(read, 192, 9, pos.valid ? u64(pos.account) : 0);
      }
      break;
    case kTblRecord:
      if (index < records_.size()) record_words(read, records_[index], records_[index]);
      break;
    default:
      break;
  }
}

// A record readback with its walker view fields (live, session, account) taken from a second copy
void Model::record_words(TableRead &read, const Record &r, const Record &view) const {
  for (int w = 0; w < kTblWords; w++) {
    read.words[w] = 0;
    read.mask[w] = 0;
  }
  read.specified = true;

  // Record part as the ops up to c - 11 left it. A pointer without a record reads as zero, and
  // a record with no replace pending shows its current terms as its new terms.
  bool held = r.live;
  u32 new_qty = r.replace_pending ? r.new_qty : r.qty;
  i64 new_credit = r.replace_pending ? r.new_notional_res : r.notional_res;
  put(read, 0, 32, held ? r.filled : 0);
  put(read, 32, 63, held ? u64(new_credit) : 0);
  put(read, 95, 32, held ? new_qty : 0);
  put(read, 127, 63, held ? u64(r.notional_res) : 0);
  put(read, 190, 32, held ? r.qty : 0);
  put(read, 222, 3, held ? u64(r.order_type & 7) : 0);
  put(read, 225, 1, held ? u64(r.side & 1) : 0);
  put(read, 226, 32, held ? r.instrument : 0);
  put(read, 258, 2, held ? u64(r.pos_way) : 0);
  put(read, 260, 12, held ? u64(r.pos_set) : 0);
  put(read, 272, 9, held ? u64(r.account) : 0);
  put(read, 281, 32, held ? r.token : 0);
  put(read, 313, 3, held ? u64(r.session) : 0);
  put(read, 316, 3, held ? u64(r.owner) : 0);
  put(read, 319, 1, held && r.cancel_pending);
  put(read, 320, 1, held && r.replace_pending);
  put(read, 321, 2, !held ? 0 : (r.closed ? 2 : 1));

  // Walker entry as the ops up to c - 10 left the view, zero unless the order is live there
  bool open = view.live && !view.closed;
  put(read, 352, 9, open ? u64(view.account) : 0);
  put(read, 361, 3, open ? u64(view.session) : 0);
  put(read, 364, 1, open && view.cancel_pending);
  put(read, 365, 1, open);
}

// Register contents at a quiet point. Returns false for a register the model does not predict.
bool Model::reg_value(u32 addr, u32 *value) const {
  bool pin_global = !pin_history_.empty() && pin_history_.back().first;
  u32 pin_session = pin_history_.empty() ? 0 : pin_history_.back().second;
  *value = 0;
  if (addr >= 0x0100 && addr < 0x0100 + 4 * kNumReasons) {
    *value = u32(reject_counts_[(addr - 0x0100) / 4]);
    return true;
  }
  if (addr >= 0x0200 && addr < 0x0200 + 4 * kNumEvents) {
    *value = u32(event_counts_[(addr - 0x0200) / 4]);
    return true;
  }
  if (addr >= kRegMode && addr < kRegMode + 4 * u32(sizes_.accounts)) {
    *value = u32(mode_[(addr - kRegMode) / 4]);
    return true;
  }
  if (addr >= kRegTblData && addr < kRegTblData + 4 * kTblWords) {
    *value = tbl_data_[(addr - kRegTblData) / 4];
    return true;
  }
  switch (addr) {
    case 0x0000: *value = 0x4C505752u; return true;
    case 0x0004: *value = 0x00010000u; return true;
    case 0x000C:
      *value = (started_ ? 1u : 0u) | (commit_busy() ? 2u : 0u) |
               (audit_level() >= int(audit_high_) ? 4u : 0u) |
               (kill_global_reg_ || pin_global ? 8u : 0u) | (u32(active_) << 4) |
               (((kill_session_reg_ | pin_session) & 0xFF) << 8) |
               (host_cmds_.empty() && !readback_armed_ ? 0u : 0x10000u);
      return true;
    case kRegKillGlobal: *value = kill_global_reg_ ? 1 : 0; return true;
    case kRegKillSession: *value = kill_session_reg_; return true;
    case kRegAuditHigh: *value = audit_high_ & 0xFFFF; return true;
    case kRegStallLimit: *value = stall_limit_; return true;
    case 0x0020: *value = u32(live_count_); return true;
    case 0x0024: *value = u32(sizes_.records - live_count_); return true;
    case 0x0030: *value = u32(walker_seen); return true;
    case 0x0028:
    case 0x002C:
      // No kill since reset leaves every cursor idle and no pass counted.
      return kill_event_ < 0;
    case kRegTblSel: *value = tbl_sel_; return true;
    case kRegTblIndex: *value = tbl_index_; return true;
    case kRegTblCmd: return host_cmds_.empty() && !readback_armed_;
    default: return false;
  }
}

}  // namespace lpw

// DPI
lpw::Model *lpw_model_instance();

namespace {
lpw::Model::TableRead table_read;
}

extern "C" {

int lpw_model_readback_pop(int *table, int *index, long long *cycle, int *specified) {
  lpw::Model *model = lpw_model_instance();
  auto &reads = model->readbacks;
  if (reads.empty()) return 0;
  table_read = reads.front();
  reads.pop_front();
  if (lpw::Model *fork = model->fork()) {
    auto &other = fork->readbacks;
    if (!other.empty()) {
      for (int w = 0; w < lpw::kTblWords; w++)
        if (((other.front().words[w] ^ table_read.words[w]) & table_read.mask[w]) != 0)
          model->fork_note("a readback");
      other.pop_front();
    }
  }
  *table = table_read.table;
  *index = int(table_read.index);
  *cycle = (long long)table_read.cycle;
  *specified = table_read.specified ? 1 : 0;
  return 1;
}

int lpw_model_table_expect(int table, int index) {
  table_read = lpw::Model::TableRead();
  table_read.table = table;
  table_read.index = lpw::u32(index);
  lpw_model_instance()->table_words(table_read);
  return table_read.specified ? 1 : 0;
}

int lpw_model_read_word(int word) { return int(table_read.words[word]); }

// First and last cycle of the last readback's wait whose state matches the words given, or -1
long long lpw_model_readback_match(const int *seen, int last) {
  long long found = -1;
  for (const auto &entry : table_read.history) {
    bool same = true;
    for (int w = 0; w < lpw::kTblWords; w++)
      same = same && ((entry.second[w] ^ lpw::u32(seen[w])) & table_read.mask[w]) == 0;
    if (same && (found < 0 || last)) found = entry.first;
  }
  return found;
}
int lpw_model_read_mask(int word) { return int(table_read.mask[word]); }

int lpw_model_reg_value(int addr, int *value) {
  lpw::u32 word;
  int known = lpw_model_instance()->reg_value(lpw::u32(addr), &word) ? 1 : 0;
  *value = int(word);
  return known;
}
}
