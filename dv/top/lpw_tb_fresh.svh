// RECORD READBACK OF A POINTER AS ITS ORDER TAKES IT
// After reset the free list is empty, so the k-th accepted new order takes pointer k - 1. Each
// round reads the next never-used pointer with RECORD while the new order that takes it is
// granted d cycles from the command write W, with d swept over about -16 to +16. No op of a round
// reads the record RAM, so the readback reads in W + 2 and must show the record exactly when the
// grant is at a position up to W - 9, and zero in [322:0] otherwise.
localparam int FreshWords = 12;
localparam int FreshLead = 3;

task automatic fresh_new_order(int unsigned token, output longint seq, output bit ok);
  seq = send_new(0, 0, 0, 0, token, 100, 1, 10);
  drain();
  ok = dut_accept.exists(key_of(0, seq)) && dut_accept[key_of(0, seq)];
endtask

task automatic test_readback_fresh();
  int present, absent, calibrated, latency, rounds;
  int hits[int];
  longint seq;
  bit ok;
  directed_setup(4);
  rounds = 0;

  // orders ahead of the sweep
  for (int k = 0; k < FreshLead; k++) begin
    int unsigned token;
    token = dir_token++;
    fresh_new_order(token, seq, ok);
    if (!ok) error($sformatf("readback fresh: lead order %0d not accepted", k));
    if (lpw_model_record_ptr(0, int'(token)) != k)
      error($sformatf("readback fresh: lead order %0d holds pointer %0d", k,
                      lpw_model_record_ptr(0, int'(token))));
  end

  // sweep, the first round measures the delay from send to grant against the command write
  present = 0;
  absent = 0;
  calibrated = 0;
  latency = 0;
  for (int target = -16; target <= 16; target++) begin
    int unsigned token;
    int ptr, offset, send_at, command_at, model_table, model_index, specified;
    longint write_cycle, grant, last_cycle;
    logic [511:0] data;
    bit expect_record, shows_record;
    string name, text;
    ptr = FreshLead + rounds;
    name = $sformatf("readback fresh, pointer %0d", ptr);
    axil.write(RegTblSel, TBL_RECORD);
    axil.write(RegTblIndex, ptr);
    axil_sync();
    readback_flush();
    axil.results.delete();
    command_writes.delete();

    offset = calibrated ? target - latency : 0;
    send_at = offset < 0 ? 0 : offset;
    command_at = offset < 0 ? -offset : 0;
    token = dir_token++;
    feed_watch = 1;
    even_cycle();
    for (int c = 0; c <= 40; c++) begin
      if (c == send_at) seq = send_new(0, 0, 0, 0, token, 100, 1, 10);
      if (c == command_at) readback_command_q(FreshWords);
      @(negedge clk);
    end
    axil_sync();
    feed_watch = 0;
    data = software.pop_words(FreshWords);
    drain();
    rounds++;

    // command write, grant and the model's entry
    if (command_writes.size() != 1) begin
      error($sformatf("%s: %0d command writes seen", name, command_writes.size()));
      continue;
    end
    write_cycle = command_writes[0];
    grant = grant_of(0, seq);
    if (grant < 0 || !dut_accept[key_of(0, seq)]) begin
      error($sformatf("%s: the new order was not granted and accepted", name));
      continue;
    end
    if (lpw_model_record_ptr(0, int'(token)) != ptr)
      error($sformatf("%s: the new order holds pointer %0d", name,
                      lpw_model_record_ptr(0, int'(token))));
    if (!calibrated) begin
      latency = int'(grant - write_cycle);
      calibrated = 1;
    end
    model_table = -1;
    for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
      if (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) break;
      model_table = -1;
      @(negedge clk);
    end
    if (model_table != TBL_RECORD || model_index != ptr)
      error($sformatf("%s: the model took index %0d of table %0d", name, model_index, model_table));
    else begin
      text = entry_diff(FreshWords, data);
      if (text != "")
        error($sformatf("%s, grant - W %0d:%s", name, int'(grant - write_cycle), text));
    end

    // the rule itself, read in W + 2 and showing the ops up to W - 9
    expect_record = grant <= write_cycle - 9;
    shows_record = data[322:0] != '0;
    hits[int'(grant-write_cycle)]++;
    if (shows_record) present++;
    else absent++;
    if (expect_record && (!shows_record || data[322:321] != 2'd1))
      error($sformatf("%s: grant - W %0d, the record must be there, read state %0d [322:0] %h",
                      name, int'(grant - write_cycle), data[322:321], data[322:0]));
    if (!expect_record && shows_record)
      error($sformatf("%s: grant - W %0d, the record is not there yet, read [322:0] %h", name,
                      int'(grant - write_cycle), data[322:0]));
  end
  $display("readback fresh: %0d rounds, record there %0d, zero %0d", rounds, present, absent);
  $display("readback fresh: grant - W%s", hits_text(hits));
  if (present == 0 || absent == 0)
    error("readback fresh: the sweep missed one of the two outcomes");
  close_all();
  check_state(4);
endtask

task automatic run_fresh_test(string name, output bit found);
  found = 1;
  case (name)
    "readback_fresh": test_readback_fresh();
    default: found = 0;
  endcase
endtask
