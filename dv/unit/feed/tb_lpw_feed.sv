// Unit testbench of the reference price feed inside the instrument lookup.
`timescale 1ns / 100ps

module tb_lpw_feed #(
  parameter int unsigned InstBuckets = 4
);

  import lpw_pkg::*;

  localparam int unsigned BucketAW = $clog2(InstBuckets);
  localparam int unsigned NumRams = 4;
  localparam int unsigned NumSlots = NumRams * InstBuckets;
  localparam int unsigned InstW = $bits(inst_entry_t);
  localparam int unsigned RefW = $bits(refprice_entry_t);

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = !clk_i;

  // DUT
  logic                          init_i;
  logic             [      11:0] init_addr_i;
  logic                          phase_i;
  logic                          pre_valid_i;
  op_pre_t                       pre_i;
  logic                          op_valid_i;
  op_t                           op_i;
  logic                          inst_found_o;
  inst_entry_t                   inst_o;
  refprice_entry_t               ref_o;
  logic                          tbl_req_valid_i;
  tbl_req_t                      tbl_req_i;
  logic                          tbl_rsp_valid_o;
  tbl_rsp_t                      tbl_rsp_o;
  logic                          ref_tvalid_i;
  logic                          ref_tready_o;
  logic             [  BeatW-1:0] ref_tdata_i;
  logic                          ref_tlast_i;
  logic                          feed_malformed_o;
  logic                          feed_unknown_o;

  lpw_lookup #(
    .InstBuckets(InstBuckets)
  ) dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_i          (init_i),
    .init_addr_i     (init_addr_i),
    .phase_i         (phase_i),
    .pre_valid_i     (pre_valid_i),
    .pre_i           (pre_i),
    .op_valid_i      (op_valid_i),
    .op_i            (op_i),
    .inst_found_o    (inst_found_o),
    .inst_o          (inst_o),
    .ref_o           (ref_o),
    .tbl_req_valid_i (tbl_req_valid_i),
    .tbl_req_i       (tbl_req_i),
    .tbl_rsp_valid_o (tbl_rsp_valid_o),
    .tbl_rsp_o       (tbl_rsp_o),
    .ref_tvalid_i    (ref_tvalid_i),
    .ref_tready_o    (ref_tready_o),
    .ref_tdata_i     (ref_tdata_i),
    .ref_tlast_i     (ref_tlast_i),
    .feed_malformed_o(feed_malformed_o),
    .feed_unknown_o  (feed_unknown_o)
  );

  // RUN CONTROL
  int unsigned seed;
  int unsigned cycles;
  int          errors = 0;
  longint      t;  // cycle number from cycle 0 of the current run

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", t, text);
  endfunction

  // CRC-32C
  // Written from the specification's hash definition, apart from the package.
  function automatic logic [31:0] crc32c_id(logic [31:0] id);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 4; b++) begin
      crc ^= 32'(id[8*b+:8]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic int unsigned bucket_of(logic [31:0] id, int way);
    logic [31:0] h;
    h = crc32c_id(id);
    return way == 0 ? int'(h[11:0]) % InstBuckets : int'(h[27:16]) % InstBuckets;
  endfunction

  function automatic int unsigned slot_index(int way, int unsigned bucket, int slot);
    return way * InstBuckets * 2 + bucket * 2 + slot;
  endfunction

  // REFERENCE MODEL
  // Slots are numbered as the control port numbers them.
  inst_entry_t     m_inst [NumSlots];
  refprice_entry_t m_price[NumSlots];

  function automatic int find_slot(logic [31:0] id);
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        int unsigned i;
        i = slot_index(way, bucket_of(id, way), slot);
        if (m_inst[i].valid && m_inst[i].instrument == id) return int'(i);
      end
    end
    return -1;
  endfunction

  // feed port
  int          m_beat;
  bit          m_type_ok;
  logic [31:0] m_beat_inst;
  bit          m_update_valid;
  logic [31:0] m_update_inst;
  logic [63:0] m_update_price;
  bit          m_malformed_next;
  // lookups by their cycle, and lookups in flight by the cycle of their write
  bit          m_lookup_at  [longint];
  bit          m_write_due  [longint];
  int          m_write_slot [longint];
  logic [63:0] m_write_price[longint];

  // host command
  typedef enum int {
    HOST_NONE,
    HOST_READ_INST,
    HOST_READ_REF,
    HOST_WRITE_INST,
    HOST_WRITE_REF,
    HOST_MOVE
  } host_kind_e;

  host_kind_e       m_host;
  longint           m_host_from;  // first cycle in progress
  longint           m_host_first;  // first step, -1 until known
  int               m_host_index;
  int               m_host_dst;
  logic [511:0]     m_host_wdata;
  inst_entry_t      m_move_inst;
  refprice_entry_t  m_move_price;
  bit               m_rsp_expected;
  logic [511:0]     m_rsp_data;
  bit               m_rsp_error;

  function automatic bit host_in_progress(longint c);
    longint last;
    if (m_host == HOST_NONE || c < m_host_from) return 0;
    if (m_host_first < 0) return 1;
    case (m_host)
      HOST_MOVE: last = m_host_first + ((m_host_dst == m_host_index) ? 5 : 7);
      HOST_READ_INST, HOST_READ_REF: last = m_host_first + 3;
      default:   last = m_host_first + 1;
    endcase
    return c <= last;
  endfunction

  // expected outputs of cycle t
  bit e_ready;
  bit e_lookup;

  function automatic void model_reset();
    foreach (m_inst[i]) begin
      m_inst[i]  = '0;
      m_price[i] = '0;
    end
    m_beat = 0;
    m_type_ok = 0;
    m_update_valid = 0;
    m_malformed_next = 0;
    m_lookup_at.delete();
    m_write_due.delete();
    m_write_slot.delete();
    m_write_price.delete();
    m_host = HOST_NONE;
    m_rsp_expected = 0;
  endfunction

  // Decides the host's first step and the feed's port state for cycle t,
  // before any transfer of t is known. The first step waits while an update
  // is between its lookup and its price write.
  function automatic void model_cycle_start();
    if (m_host != HOST_NONE && m_host_first < 0 && t >= m_host_from && (t % 2 == 1)) begin
      if ((m_write_due.exists(t) && m_write_slot[t] >= 0) || m_lookup_at.exists(t - 2)) host_delayed++;
      else m_host_first = t;
    end
    if (m_host == HOST_MOVE && host_in_progress(t) && m_update_valid && m_host_index < int'(NumSlots) &&
        m_inst[m_host_index].valid && m_inst[m_host_index].instrument == m_update_inst)
      move_races++;
    e_lookup = m_update_valid && (t % 2 == 1) && !host_in_progress(t);
    e_ready  = !host_in_progress(t) && (!m_update_valid || e_lookup);
  endfunction

  // Applies cycle t: host steps, feed writes and lookups, then the port transfer.
  function automatic void model_cycle_end(bit transfer, logic [63:0] data, bit last);
    if (m_host != HOST_NONE && m_host_first >= 0) begin
      case (m_host)
        HOST_READ_INST: if (t == m_host_first) m_rsp_data = 512'(m_inst[m_host_index]);
        HOST_READ_REF:  if (t == m_host_first) m_rsp_data = 512'(m_price[m_host_index]);
        HOST_WRITE_INST: if (t == m_host_first) m_inst[m_host_index] = m_host_wdata[InstW-1:0];
        HOST_WRITE_REF:  if (t == m_host_first) m_price[m_host_index] = m_host_wdata[RefW-1:0];
        HOST_MOVE: begin
          if (t == m_host_first) begin
            m_move_inst  = m_inst[m_host_index];
            m_move_price = m_price[m_host_index];
          end
          if (t == m_host_first + 4) begin
            m_inst[m_host_dst]  = m_move_inst;
            m_price[m_host_dst] = m_move_price;
          end
          if (t == m_host_first + 6 && m_host_dst != m_host_index) begin
            m_inst[m_host_index]  = '0;
            m_price[m_host_index] = '0;
          end
        end
        default: ;
      endcase
      if (!host_in_progress(t + 1) && t + 1 > m_host_first) begin
        m_rsp_expected = 1;
        m_rsp_error = 0;
        m_host = HOST_NONE;
      end
    end

    if (m_write_due.exists(t)) begin
      if (m_write_slot[t] >= 0) m_price[m_write_slot[t]] = '{valid: 1'b1, price: m_write_price[t]};
      m_write_due.delete(t);
    end

    if (m_lookup_at.exists(t - 2)) m_lookup_at.delete(t - 2);
    if (e_lookup) begin
      m_lookup_at[t]     = 1;
      m_write_due[t+4]   = 1;
      m_write_slot[t+4]  = find_slot(m_update_inst);
      m_write_price[t+4] = m_update_price;
      m_update_valid     = 0;
    end

    m_malformed_next = 0;
    if (transfer) begin
      if (last) begin
        if (m_beat == 1 && m_type_ok) begin
          m_update_valid = 1;
          m_update_inst  = m_beat_inst;
          m_update_price = data;
        end else begin
          m_malformed_next = 1;
        end
        m_beat = 0;
      end else begin
        if (m_beat == 0) begin
          m_type_ok   = data[7:0] == 8'h21;
          m_beat_inst = data[63:32];
        end
        m_beat = (m_beat == 0) ? 1 : 2;
      end
    end
  endfunction

  // STIMULUS
  logic [31:0] ids[12];
  logic [63:0] feed_q[$];
  bit          feed_last_q[$];
  bit          next_op_valid;  // order op of the next cycle, G + 1
  op_t         next_op;
  int          valid_pct;
  int          host_pct;
  int          order_pct;
  bit          only_updates;
  int unsigned sweep_reads[$];
  int          rsp_wait;
  longint      order_cycle[$];
  logic [31:0] order_id[$];
  bit          pend_found[longint];
  inst_entry_t pend_inst[longint];
  refprice_entry_t pend_ref[longint];
  longint      updates, unknowns, malformed, host_cmds, ready_cycles, priced_orders;
  longint      host_delayed, move_races;

  function automatic inst_entry_t random_entry(logic [31:0] id, bit valid);
    inst_entry_t e;
    e = '0;
    e.instrument = id;
    e.valid = valid;
    e.restricted = 1'($urandom);
    e.collar_mode = collar_mode_e'($urandom_range(0, 2));
    e.lot_shift = 5'($urandom_range(0, 3));
    e.collar_frac = 16'($urandom);
    e.lot_inv = $urandom;
    e.lot_max = $urandom;
    e.collar_ticks = $urandom;
    return e;
  endfunction

  // One random message: mostly updates of known IDs, some unknown and some malformed
  function automatic void queue_message();
    int kind;
    logic [31:0] id;
    kind = only_updates ? $urandom_range(0, 89) : $urandom_range(0, 99);
    id = (kind < 75) ? ids[$urandom_range(0, 11)] : $urandom;
    if (kind < 90) begin
      feed_q.push_back({id, 24'($urandom), 8'h21});
      feed_last_q.push_back(0);
      feed_q.push_back({$urandom, $urandom});
      feed_last_q.push_back(1);
    end else if (kind < 94) begin
      logic [7:0] bad_type;
      bad_type = 8'($urandom);
      if (bad_type == 8'h21) bad_type = 8'h22;
      feed_q.push_back({id, 24'($urandom), bad_type});
      feed_last_q.push_back(0);
      feed_q.push_back({$urandom, $urandom});
      feed_last_q.push_back(1);
    end else if (kind < 97) begin
      feed_q.push_back({id, 24'd0, 8'h21});
      feed_last_q.push_back(1);
    end else begin
      int beats;
      beats = $urandom_range(3, 5);
      for (int b = 0; b < beats; b++) begin
        feed_q.push_back(b == 0 ? {id, 24'd0, 8'h21} : {$urandom, $urandom});
        feed_last_q.push_back(b == beats - 1);
      end
    end
  endfunction

  // Picks a host command for the request cycle, or none
  function automatic void host_command(output bit valid, output tbl_req_t req);
    int kind;
    int unsigned id_pick;
    logic [31:0] id;
    int way;
    valid = 0;
    req   = '0;
    if (m_host != HOST_NONE || m_rsp_expected) return;
    if (sweep_reads.size() != 0) begin
      int unsigned r;
      r = sweep_reads.pop_front();
      valid = 1;
      req.table_id = r[16] ? TBL_INSTRUMENT : TBL_REFPRICE;
      req.index = 16'(r);
      m_host = r[16] ? HOST_READ_INST : HOST_READ_REF;
      m_host_index = int'(req.index);
      m_host_from = t + 1;
      m_host_first = -1;
      m_rsp_data = '0;
      host_cmds++;
      return;
    end
    if ($urandom_range(0, 99) >= host_pct) return;
    valid = 1;
    kind = $urandom_range(0, 99);
    id_pick = $urandom_range(0, 11);
    id = ids[id_pick];
    way = $urandom_range(0, 1);
    req.index = 16'(slot_index(way, bucket_of(id, way), $urandom_range(0, 1)));
    if ($urandom_range(0, 9) == 0) req.index = 16'($urandom_range(0, NumSlots - 1));
    if ($urandom_range(0, 49) == 0) req.index = 16'(NumSlots + $urandom_range(0, 3));
    m_host_index = int'(req.index);
    m_host_from  = t + 1;
    m_host_first = -1;
    m_rsp_data   = '0;
    if (kind < 35) begin
      req.table_id = TBL_INSTRUMENT;
      req.write = 1;
      req.wdata = 512'(random_entry(id, $urandom_range(0, 5) != 0));
      m_host = HOST_WRITE_INST;
    end else if (kind < 55) begin
      req.table_id = TBL_REFPRICE;
      req.write = 1;
      req.wdata = 512'({1'($urandom), $urandom, $urandom});
      m_host = HOST_WRITE_REF;
    end else if (kind < 65) begin
      req.table_id = TBL_INSTRUMENT;
      m_host = HOST_READ_INST;
    end else if (kind < 75) begin
      req.table_id = TBL_REFPRICE;
      m_host = HOST_READ_REF;
    end else begin
      int src;
      src = find_slot(id);
      req.table_id = TBL_MOVE_INST;
      req.write = 1;
      if (src >= 0) req.index = 16'(src);
      m_host_index = int'(req.index);
      way = $urandom_range(0, 1);
      m_host_dst = int'(slot_index(way, bucket_of(id, way), $urandom_range(0, 1)));
      if ($urandom_range(0, 49) == 0) m_host_dst = NumSlots + 1;
      req.wdata = 512'(m_host_dst);
      m_host = HOST_MOVE;
    end
    m_host_wdata = req.wdata;
    if (m_host_index >= int'(NumSlots) || (m_host == HOST_MOVE && m_host_dst >= int'(NumSlots))) begin
      m_host = HOST_NONE;
      m_rsp_expected = 1;
      m_rsp_error = 1;
    end
    host_cmds++;
  endfunction

  // ONE CYCLE
  task automatic run_cycle(bit in_init);
    bit          transfer;
    bit          req_valid;
    tbl_req_t    req;
    logic [31:0] oid;

    @(negedge clk_i);
    init_i  = in_init;
    phase_i = !in_init && (t % 2 == 1);
    if (!in_init) model_cycle_start();
    else begin
      e_ready  = 0;
      e_lookup = 0;
    end

    // feed source
    if (feed_q.size() < 8) queue_message();
    ref_tvalid_i = ($urandom_range(0, 99) < valid_pct);
    ref_tdata_i  = feed_q[0];
    ref_tlast_i  = feed_last_q[0];

    // orders: addresses in G, op in G + 1
    op_valid_i = next_op_valid;
    op_i = next_op;
    next_op_valid = 0;
    next_op = '0;
    pre_valid_i = 0;
    pre_i = op_pre_t'({$urandom, $urandom, $urandom});
    if (!in_init && !phase_i && $urandom_range(0, 99) < order_pct) begin
      oid = ($urandom_range(0, 9) == 0) ? $urandom : ids[$urandom_range(0, 11)];
      pre_valid_i = 1;
      pre_i.inst_bucket[0] = InstBucketW'(bucket_of(oid, 0));
      pre_i.inst_bucket[1] = InstBucketW'(bucket_of(oid, 1));
      next_op_valid = 1;
      next_op.hdr.instrument = oid;
      next_op.pre = pre_i;
      order_cycle.push_back(t);
      order_id.push_back(oid);
    end

    // host command, passed in W + 1
    tbl_req_valid_i = 0;
    tbl_req_i = '0;
    if (!in_init) begin
      host_command(req_valid, req);
      tbl_req_valid_i = req_valid;
      tbl_req_i = req;
    end

    #0.5;
    if (ref_tready_o !== e_ready) error($sformatf("tready %b, expected %b", ref_tready_o, e_ready));
    transfer = ref_tvalid_i && e_ready;
    if (e_ready) ready_cycles++;

    // predicted events of this cycle
    if (in_init && (feed_malformed_o || feed_unknown_o)) error("feed event during the sweep");
    if (!in_init) begin
      if (feed_malformed_o !== m_malformed_next) error("MALFORMED_FEED pulse differs");
      if (feed_unknown_o !== (m_write_due.exists(t) && m_write_slot[t] < 0))
        error("FEED_UNKNOWN pulse differs");
      if (m_write_due.exists(t)) begin
        if (m_write_slot[t] < 0) unknowns++;
        else updates++;
      end
      if (m_malformed_next) malformed++;
    end

    // order results in G + 4 against the model as every write requested before G left it
    if (order_cycle.size() != 0 && order_cycle[0] == t) begin
      int s;
      s = find_slot(order_id[0]);
      pend_found[t+4] = s >= 0;
      pend_inst[t+4]  = s >= 0 ? m_inst[s] : '0;
      pend_ref[t+4]   = s >= 0 ? m_price[s] : '0;
      void'(order_cycle.pop_front());
      void'(order_id.pop_front());
    end
    if (pend_found.exists(t)) begin
      if (inst_found_o !== pend_found[t]) error($sformatf("order found %b, expected %b", inst_found_o, pend_found[t]));
      else if (pend_found[t] && (inst_o !== pend_inst[t] || ref_o !== pend_ref[t]))
        error($sformatf("order entry or price differs: price %0d valid %b, expected %0d valid %b",
                        ref_o.price, ref_o.valid, pend_ref[t].price, pend_ref[t].valid));
      if (pend_found[t] && pend_ref[t].valid) priced_orders++;
      pend_found.delete(t);
      pend_inst.delete(t);
      pend_ref.delete(t);
    end

    // table responses
    rsp_wait = m_rsp_expected ? rsp_wait + 1 : 0;
    if (rsp_wait > 2)
      error($sformatf("table response missing: kind %0d index %0d dst %0d from %0d first %0d err %b",
                      m_host, m_host_index, m_host_dst, m_host_from, m_host_first, m_rsp_error));
    if (tbl_rsp_valid_o) begin
      if (!m_rsp_expected) error("table response without a command");
      else if (tbl_rsp_o.error !== m_rsp_error) error("table response error bit differs");
      else if (!m_rsp_error && tbl_rsp_o.rdata !== m_rsp_data) error("table read data differs");
      m_rsp_expected = 0;
      rsp_wait = 0;
    end

    @(posedge clk_i);
    if (transfer) begin
      void'(feed_q.pop_front());
      void'(feed_last_q.pop_front());
    end
    if (!in_init) begin
      model_cycle_end(transfer, ref_tdata_i, ref_tlast_i);
      t++;
    end
  endtask

  task automatic reset_and_sweep();
    rst_ni = 1'b0;
    init_i = 1'b1;
    init_addr_i = '0;
    phase_i = 1'b0;
    ref_tvalid_i = 1'b0;
    pre_valid_i = 1'b0;
    op_valid_i = 1'b0;
    next_op_valid = 1'b0;
    tbl_req_valid_i = 1'b0;
    repeat (3) @(negedge clk_i);
    if (ref_tready_o !== 1'b0) error("tready high in reset");
    if (feed_malformed_o !== 1'b0 || feed_unknown_o !== 1'b0 || tbl_rsp_valid_o !== 1'b0)
      error("an event or a table response is raised in reset");
    rst_ni = 1'b1;
    model_reset();
    order_cycle.delete();
    order_id.delete();
    pend_found.delete();
    pend_inst.delete();
    pend_ref.delete();
    t = 0;
    for (int a = 0; a < InstBuckets; a++) begin
      init_addr_i = 12'(a);
      run_cycle(1);
    end
  endtask

  // PHASES
  // Every phase ends by reading back each slot and price, so a price written to
  // the wrong slot or lost is seen even when no order looked at it.
  task automatic run_traffic(int n, int vpct, int hpct, int opct);
    valid_pct = vpct;
    host_pct  = hpct;
    order_pct = opct;
    for (int i = 0; i < n; i++) run_cycle(0);
  endtask

  task automatic read_back_all();
    for (int i = 0; i < NumSlots; i++) begin
      sweep_reads.push_back(i);
      sweep_reads.push_back(32'h1_0000 | i);
    end
    for (int i = 0; sweep_reads.size() != 0 || m_host != HOST_NONE || m_rsp_expected; i++) begin
      if (i == 4 * NumSlots * 20) begin
        error("read-back of every slot did not finish");
        break;
      end
      run_cycle(0);
    end
  endtask

  task automatic run_phase(int n, int vpct, int hpct, int opct);
    run_traffic(n, vpct, hpct, opct);
    read_back_all();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    foreach (ids[i]) ids[i] = $urandom;

    reset_and_sweep();
    // place every instrument through the control port first
    run_phase(2000, 0, 100, 0);

    // full rate updates and orders, no host commands
    begin
      longint ready_before, t_before;
      ready_before = ready_cycles;
      t_before = t;
      only_updates = 1;
      run_traffic(int'(cycles / 4), 100, 0, 100);
      only_updates = 0;
      $display("full rate: tready high in %0d of %0d cycles", ready_cycles - ready_before, t - t_before);
      if ((ready_cycles - ready_before) * 100 < (t - t_before) * 99)
        error($sformatf("full rate: tready high in %0d of %0d cycles", ready_cycles - ready_before, t - t_before));
      read_back_all();
    end

    // mixed traffic with host commands
    run_phase(int'(cycles / 2), 70, 20, 60);
    run_phase(int'(cycles / 4), 100, 60, 100);

    // reset in mid traffic, then traffic again
    reset_and_sweep();
    run_phase(1000, 50, 100, 0);
    run_phase(int'(cycles / 4), 90, 10, 80);

    $display("feed: %0d updates written, %0d unknown, %0d malformed, %0d host commands",
             updates, unknowns, malformed, host_cmds);
    $display("feed: %0d host commands behind a feed write, %0d cycles of an update held by a move of its instrument",
             host_delayed, move_races);
    if (host_delayed < 10 || move_races < 10) error("a race between host commands and the feed was too rare");
    if (updates < 1000 || unknowns < 10 || malformed < 10 || host_cmds < 100 || priced_orders < 1000)
      error("too little traffic of some kind");
    if (errors == 0) $display("TEST PASSED: feed_random seed %0d, %0d updates, %0d orders with a price", seed, updates, priced_orders);
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(100 * 200000);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
