// Register-level software: table writes, commits and instrument placement.
class lpw_tb_soft;
  lpw_axil_bfm axil;
  int inst_buckets;
  int unsigned slot_id[];
  bit slot_valid[];
  int unsigned inst_ids[$];
  int inst_lot[int unsigned];
  string failures[$];

  function new(lpw_axil_bfm master, int buckets);
    axil = master;
    inst_buckets = buckets;
    clear();
  endfunction

  function void clear();
    slot_id = new[4 * inst_buckets];
    slot_valid = new[4 * inst_buckets];
    inst_ids.delete();
    inst_lot.delete();
  endfunction

  function void fail(string text);
    failures.push_back(text);
  endfunction

  function void tbl_write(int table_id, int index, logic [511:0] data, int words);
    axil.write(RegTblSel, table_id);
    axil.write(RegTblIndex, index);
    for (int w = 0; w < words; w++) axil.write(RegTblData + 16'(4 * w), data[32*w+:32]);
    axil.write(RegTblCmd, 2);
    axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
  endfunction

  // Queues a table read. Its words land in axil.results after axil_sync.
  function void tbl_read_q(int table_id, int index, int words);
    axil.write(RegTblSel, table_id);
    axil.write(RegTblIndex, index);
    axil.write(RegTblCmd, 1);
    axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
    for (int w = 0; w < words; w++) axil.read(RegTblData + 16'(4 * w));
  endfunction

  function logic [511:0] pop_words(int words);
    logic [511:0] data;
    data = '0;
    for (int w = 0; w < words; w++)
    data[32*w+:32] = axil.results.size() ? axil.results.pop_front() : '0;
    return data;
  endfunction

  function void commit_q();
    axil.write(RegCtrl, 1);
    axil.poll(RegStatus, 32'h2, 32'h0);
  endfunction

  function void set_session(int port, int session, bit enable, int account);
    logic [511:0] data;
    data = '0;
    data[8:0] = 9'(account);
    data[9] = enable;
    tbl_write(TBL_SESSION_CFG, port * 8 + session, data, 1);
  endfunction

  function void set_limits(int account, longint credit, longint long_limit, longint short_limit,
                           longint max_notional, longint min_notional, int unsigned max_qty,
                           bit buy_allow, bit sell_allow, logic [7:0] type_allow);
    logic [511:0] data;
    data = '0;
    data[63:0] = credit;
    data[127:64] = long_limit;
    data[191:128] = short_limit;
    data[255:192] = max_notional;
    data[319:256] = min_notional;
    data[351:320] = max_qty;
    data[352] = buy_allow;
    data[353] = sell_allow;
    data[367:360] = type_allow;
    tbl_write(TBL_ACCOUNT_LIM, account, data, 14);
  endfunction

  function void set_firm_limit(longint limit);
    logic [511:0] data;
    data = '0;
    data[63:0] = limit;
    tbl_write(TBL_FIRM_LIM, 0, data, 2);
  endfunction

  function void set_session_rate(int session, int unsigned interval, int unsigned burst);
    logic [511:0] data;
    data = '0;
    data[31:0] = interval;
    data[63:32] = burst;
    tbl_write(TBL_SESSION_RATE, session, data, 2);
  endfunction

  function void set_mode(int account, int mode);
    axil.write(RegMode + 16'(4 * account), mode);
  endfunction

  // Instrument placement with cuckoo moves, done the way software would
  function int slot_of(int way, int bucket, int slot);
    return way * inst_buckets * 2 + bucket * 2 + slot;
  endfunction

  function int bucket_of(int unsigned id, int way);
    int unsigned h;
    h = lpw_model_inst_hash(id);
    return way == 0 ? int'(h[11:0] & (inst_buckets - 1)) : int'(h[27:16] & (inst_buckets - 1));
  endfunction

  function void write_inst_slot(int slot, lpw_tb_inst_t inst);
    logic [511:0] data;
    int unsigned odd;
    int shift;
    data = '0;
    data[63:0] = inst.ref_price;
    data[64] = inst.ref_valid;
    tbl_write(TBL_REFPRICE, slot, data, 3);
    odd   = inst.lot;
    shift = 0;
    while (odd[0] == 0) begin
      odd = odd >> 1;
      shift++;
    end
    data = '0;
    data[31:0] = inst.id;
    data[32] = 1'b1;
    data[33] = inst.restricted;
    data[35:34] = 2'(inst.collar_mode);
    data[40:36] = 5'(shift);
    data[63:48] = 16'(inst.collar_frac);
    data[95:64] = odd_inverse(odd);
    data[127:96] = 32'hFFFF_FFFF / odd;
    data[159:128] = inst.collar_ticks;
    tbl_write(TBL_INSTRUMENT, slot, data, 6);
    slot_id[slot] = inst.id;
    slot_valid[slot] = 1;
  endfunction

  // Breadth-first search for a cuckoo path to a free slot, then moves from its far end.
  function void place_instrument(lpw_tb_inst_t inst);
    int parent[int];
    int queue[$];
    int target;
    int path[$];
    target = -1;
    for (int way = 0; way < 2 && target < 0; way++) begin
      for (int s = 0; s < 2; s++) begin
        int slot;
        slot = slot_of(way, bucket_of(inst.id, way), s);
        if (!slot_valid[slot]) begin
          target = slot;
          parent[slot] = -1;
          break;
        end
        if (!parent.exists(slot)) begin
          parent[slot] = -1;
          queue.push_back(slot);
        end
      end
    end
    while (target < 0 && queue.size() != 0) begin
      int slot, way, other_way, other_bucket;
      slot = queue.pop_front();
      way = slot / (inst_buckets * 2);
      other_way = 1 - way;
      other_bucket = bucket_of(slot_id[slot], other_way);
      for (int s = 0; s < 2 && target < 0; s++) begin
        int next;
        next = slot_of(other_way, other_bucket, s);
        if (parent.exists(next)) continue;
        parent[next] = slot;
        if (!slot_valid[next]) target = next;
        else queue.push_back(next);
      end
    end
    if (target < 0) begin
      fail($sformatf("instrument %0d: no cuckoo path", inst.id));
      return;
    end
    while (parent[target] >= 0) begin
      int source;
      logic [511:0] data;
      source = parent[target];
      data = '0;
      data[13:0] = 14'(target);
      tbl_write(TBL_MOVE_INST, source, data, 1);
      slot_id[target] = slot_id[source];
      slot_valid[target] = 1;
      slot_valid[source] = 0;
      target = source;
    end
    write_inst_slot(target, inst);
    inst_ids.push_back(inst.id);
    inst_lot[inst.id] = inst.lot;
  endfunction

endclass
