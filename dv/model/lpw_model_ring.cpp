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
  readback_from_ = 0;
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
// An exposure or record readback takes the read cycle of an order slot without a grant. After four
// granted even cycles the arbiter leaves the fifth empty for it.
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

// FEED AND HOST STEPS OF ONE CYCLE
void Model::ring_cycle(i64 cycle) {
  bool odd = !is_even(cycle);

  // first step of a host command, in an odd cycle without a feed price write
  for (HostCmd &cmd : host_cmds_) {
    if (cmd.first_step >= 0 || cycle < cmd.written + 2) continue;
    i64 step = is_even(cmd.written + 2) ? cmd.written + 3 : cmd.written + 2;
    for (bool clash = true; clash;) {
      clash = false;
      for (const FeedWrite &w : feed_writes_) clash = clash || (w.cycle == step && w.slot >= 0);
      if (clash) step += 2;
    }
    cmd.first_step = step;
    if (cmd.table != kTblMoveInst)
      cmd.end = step + 1;
    else
      cmd.end = step + (cmd.data[0] == cmd.index ? 3 : 5);
  }
  bool busy = host_busy(cycle);

  // lookup of the waiting update
  bool was_empty = feed_reg_.empty();
  bool looked_up = false;
  if (odd && !busy && !feed_reg_.empty() && feed_reg_.front().enter <= cycle) {
    FeedUpdate update = feed_reg_.front();
    feed_reg_.pop_front();
    FeedWrite w;
    w.cycle = cycle + 2;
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
    } else if (cmd.table == kTblMoveInst) {
      int dest = int(cmd.data[0]);
      if (cycle == cmd.first_step) {
        cmd.move_entry = inst_[index];
        cmd.move_price = refprice_[index];
      } else if (cycle == cmd.first_step + 2) {
        set_slot(dest, cmd.move_entry, cmd.move_price);
      } else if (cycle == cmd.first_step + 4 && dest != index) {
        set_slot(index, InstEntry(), RefPrice());
      }
    }
  }
  while (!host_cmds_.empty() && host_cmds_.front().end >= 0 && host_cmds_.front().end < cycle)
    host_cmds_.pop_front();
  while (!table_log_.empty() && table_log_.front().cycle < cycle - 64) table_log_.pop_front();
}

}  // namespace lpw
