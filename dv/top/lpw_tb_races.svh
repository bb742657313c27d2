// MOVE OF AN INSTRUMENT AGAINST FEED UPDATES OF IT
// Every port sends buys on instrument 300 in every slot while software moves it to its other
// bucket and the feed sends two updates of it, the first swept from 6 cycles before to 20 cycles
// after the TBL_CMD write and the second right behind it. Each buy is priced at one of the three
// prices of the run, which only rise and lie further apart than the collar of 4 ticks, so a buy
// is accepted exactly when its order used that price or a later one. Any reason other than ACCEPT
// or COLLAR means that the order found no whole entry. The test places the move's first step and every feed lookup by
// the rules of Reference price feed and Indirect table access and expects each order to use the
// last price written before its grant. The second update must be the price in the new slot.
localparam int MoveBand = 4;
localparam int MoveStep = 10;
localparam longint MoveBase = 1000;

task automatic read_price(int slot, output longint price, output bit valid);
  logic [511:0] data;
  axil.results.delete();
  software.tbl_read_q(TBL_REFPRICE, slot, 3);
  axil_sync();
  data  = software.pop_words(3);
  price = longint'(data[63:0]);
  valid = data[64];
endtask

task automatic test_move_feed_race();
  int unsigned id = 300;
  int feed_hits[int], step_hits[int], waited_feeds, waited_moves, torn, mismatched, accepted;
  int total;
  directed_setup(4);
  place_collar_instrument(id, MoveBand, MoveBase);
  waited_feeds = 0;
  waited_moves = 0;
  torn = 0;
  mismatched = 0;
  accepted = 0;
  total = 0;
  for (int d = -6; d <= 20; d++) begin
    host_command_t commands[$];
    host_command_t command;
    feed_order_t orders[$];
    feed_event_t writes[$];
    bit host_write[$];
    int source, target;
    longint write_cycle, first_step, price, lookup;
    bit valid, clash;

    feed_now(id, MoveBase);
    source = slot_holding(id);
    target = move_target(source);
    if (target < 0) begin
      error("move feed race: no free slot to move to");
      break;
    end
    feed_arrivals.delete();
    command_writes.delete();
    feed_watch = 1;
    even_cycle();

    // buys in every slot, the move at cycle 10 and the two updates around it
    for (int c = 0; c < 70; c++) begin
      if (c < 56) begin
        for (int p = 0; p < 8; p++) begin
          if (strat[p].queue.size() == 0) begin
            feed_order_t o;
            o.port = p;
            o.instrument = id;
            o.price = MoveBase + MoveStep * $urandom_range(2);
            o.seq = send_new(p, (p + c) % 8, 0, 0, dir_token++, id, 1, o.price);
            orders.push_back(o);
          end
        end
      end
      if (c == 10) begin
        command.move = 1;
        command.instrument = id;
        command.price = 0;
        queue_move(source, target);
        commands.push_back(command);
      end
      if (c == 10 + 6 + d) begin
        feed.push(make_update(id, MoveBase + MoveStep));
        feed.push(make_update(id, MoveBase + 2 * MoveStep));
      end
      @(negedge clk);
    end
    axil_sync();
    drain();
    feed_watch = 0;
    if (command_writes.size() != 1 || feed_arrivals.size() != 2) begin
      error($sformatf("move feed race: %0d command writes and %0d updates seen, expected 1 and 2",
                      command_writes.size(), feed_arrivals.size()));
      close_all();
      continue;
    end

    // where the rules put the move and the updates
    price_writes(commands, writes, host_write);
    write_cycle = command_writes[0];
    first_step = write_cycle + 2;
    if (!is_odd(first_step)) first_step++;
    foreach (writes[w]) begin
      lookup = writes[w].cycle - 4;
      if (w == 0) feed_hits[int'(feed_arrivals[w].cycle - write_cycle)]++;
      if (lookup > feed_arrivals[w].cycle + 2) waited_feeds++;
    end
    do begin
      clash = 0;
      foreach (writes[w]) clash |= writes[w].cycle - 4 == first_step - 2 || writes[w].cycle == first_step;
      if (clash) first_step += 2;
    end while (clash);
    if (first_step > write_cycle + 3) waited_moves++;
    step_hits[int'(first_step - write_cycle)]++;

    // each order used a whole old or a whole new price
    foreach (orders[i]) begin
      longint grant, key;
      bit seen_accept, expect_accept;
      key = key_of(orders[i].port, orders[i].seq);
      grant = grant_of(orders[i].port, orders[i].seq);
      total++;
      if (!dut_reason.exists(key)) begin
        error($sformatf("move feed race: port %0d message %0d has no verdict", orders[i].port,
                        orders[i].seq));
        continue;
      end
      if (dut_reason[key] != RSN_ACCEPT && dut_reason[key] != RSN_COLLAR) begin
        torn++;
        error($sformatf("move feed race: port %0d message %0d granted %0d cycles after the command write, reason %0d",
                        orders[i].port, orders[i].seq, grant - write_cycle, dut_reason[key]));
        continue;
      end
      price = MoveBase;
      foreach (writes[w]) if (writes[w].cycle < grant) price = writes[w].price;
      expect_accept = orders[i].price <= price + MoveBand;
      seen_accept = dut_reason[key] == RSN_ACCEPT;
      accepted += seen_accept;
      if (seen_accept != expect_accept) begin
        mismatched++;
        error($sformatf(
              "move feed race: update %0d cycles after the command write, port %0d message %0d granted %0d cycles after it, buy at %0d against price %0d, accept %0d",
              feed_arrivals[0].cycle - write_cycle, orders[i].port, orders[i].seq,
              grant - write_cycle, orders[i].price, price, seen_accept));
      end
    end

    // the later update stays in the new slot
    check_slot(source, "move feed race, old slot");
    check_slot(target, "move feed race, new slot");
    read_price(target, price, valid);
    if (!valid || price != MoveBase + 2 * MoveStep)
      error($sformatf("move feed race: update %0d cycles after the command write, new slot price %0d valid %0d, expected %0d",
                      feed_arrivals[0].cycle - write_cycle, price, valid,
                      MoveBase + 2 * MoveStep));
    close_all();
  end
  $display("move feed race: %0d orders, %0d accepted, %0d without a whole entry, %0d not as the rules give",
           total, accepted, torn, mismatched);
  $display("move feed race: first update - command write%s", hits_text(feed_hits));
  $display("move feed race: first step of the move - command write%s", hits_text(step_hits));
  $display("move feed race: %0d updates waited for the move, %0d moves waited for an update",
           waited_feeds, waited_moves);
  if (waited_feeds == 0) error("move feed race: no update waited for the move");
  if (waited_moves == 0) error("move feed race: no move waited for an update");
  if (accepted == 0 || accepted == total) error("move feed race: the collar never told the prices apart");
  check_feed_events();
  check_state(4);
endtask

// FRAMING REPLACE BESIDE A REPORT OF ITS KEY
// Port 0 owns key K on session 0. Session 0 sends an unsolicited cancel U of K and session 1 a
// report of a key that is not live, both staged for the same first candidate cycle A0 with the
// report pointer at port 0, so U is first in the arbiter's order. Port 0 sends a replace of K
// whose tlast comes on beat 0, 1 or 2 (a FRAMING reject), swept around A0, and in half the runs
// five other ports send headers with it so that its grant waits. Port 4 shares port 0's account
// and sends orders in every slot, so the credit used in their audit records shows the report cycle
// in which U closed K. By the list of conditions in Report arbiter and report hold, the replace
// counts in A0 only when its second beat (its only beat for one beat) came in A0 - 2 or earlier and
// it is not granted by A0 - 1. It then defers U, which is passed over and placed one report cycle
// later. A replace granted in A0 + 1 whose second beat came later does not count.
localparam int FramingPorts[5] = '{1, 2, 3, 5, 6};

longint framing_beats[$];  // port 0 beats while watched
bit framing_watch = 0;

always @(negedge clk) begin
  if (framing_watch && !in_reset && strat_tvalid[0] && strat_tready[0]) framing_beats.push_back(cycle);
end

task automatic test_framing_replace_report();
  int hits[int], offsets[2][int], counted_runs, next_runs;
  longint close_offset[2];
  directed_setup(4);
  counted_runs = 0;
  next_runs = 0;
  close_offset = '{-1, -1};
  for (int round = 0; round < 6; round++) begin
    int last_at;
    bit contend;
    last_at = round % 3;
    contend = round >= 3;
    for (int d = -6; d <= 10; d++) begin
      int unsigned token;
      lpw_tb_msg_t msg;
      longint order_seq, xs, staged, grant, second_beat, credit0, closed, offset;
      longint stream[$];
      bit counts;

      token = dir_token++;
      order_seq = send_new(0, 0, 0, 0, token, 100, 100, 10);
      drain();
      expect_reason(0, order_seq, RSN_ACCEPT, 1);

      // a lone report on session 7 leaves the pointer at port 0
      report(7, RPT_FILL, 0, 32'h0B00_0000 + dir_token++, 1, 0);
      drain();

      even_cycle();
      report_ends[0].delete();
      report_at(0, RPT_UNSOL_CANCEL, 0, token, 0, 0);
      report_at(1, RPT_FILL, 0, 32'h0B00_0000 + dir_token++, 1, 0);
      framing_beats.delete();
      framing_watch = 1;
      credit0 = lpw_model_credit(0);
      closed = -1;
      for (int c = 0; c < RaceLead + 40; c++) begin
        if (c >= RaceLead - 14 && strat[4].queue.size() == 0)
          stream.push_back(send_new(4, 4, 0, 0, dir_token++, 100, 1, 10));
        if (c == RaceLead + d) begin
          if (contend)
            foreach (FramingPorts[i])
              void'(send_new(FramingPorts[i], FramingPorts[i], 0, 0, dir_token++, 100, 1, 10));
          msg = make_order(MSG_REPLACE, 0, 0, 0, token, 100, 50, 10, client_of(0));
          msg.last_at = last_at;
          xs = send_msg(0, msg);
        end
        @(negedge clk);
        if (closed < 0 && lpw_model_credit(0) < credit0) closed = cycle;
        if (lpw_model_credit(0) > credit0) credit0 = lpw_model_credit(0);
      end
      drain();
      framing_watch = 0;
      expect_reason(0, xs, RSN_FRAMING, 0);
      foreach (stream[i]) expect_reason(4, stream[i], RSN_ACCEPT, 1);
      if (report_ends[0].size() != 1 || framing_beats.size() != last_at + 1 || closed < 0) begin
        error($sformatf("framing replace: %0d reports on session 0, %0d replace beats, close seen %0d",
                        report_ends[0].size(), framing_beats.size(), closed >= 0));
        close_all();
        continue;
      end

      // does the replace count in A0
      staged = report_cycle_of(report_ends[0][0]) - 2;
      grant = grant_of(0, xs);
      second_beat = framing_beats[last_at == 0 ? 0 : 1];
      counts = second_beat <= staged - 2 && grant >= staged + 1;
      hits[int'(grant - staged)]++;
      if (grant == staged + 1 && !counts) next_runs++;
      if (counts) counted_runs++;

      // U one report cycle later exactly when the replace counts
      offset = closed - staged;
      offsets[counts][int'(offset)]++;
      if (close_offset[counts] < 0) close_offset[counts] = offset;
      else if (close_offset[counts] != offset)
        error($sformatf("framing replace: beat %0d last, second beat A0 %0d, grant A0 + %0d, counts %0d, close A0 + %0d, earlier run A0 + %0d",
                        last_at, second_beat - staged, grant - staged, counts, offset,
                        close_offset[counts]));
      check_state(4);
      close_all();
    end
  end
  $display("framing replace: replace grant - A0%s", hits_text(hits));
  $display("framing replace: close - A0 without a counting replace%s", hits_text(offsets[0]));
  $display("framing replace: close - A0 with a counting replace%s", hits_text(offsets[1]));
  $display("framing replace: %0d runs granted in A0 + 1 without counting, %0d runs counting",
           next_runs, counted_runs);
  if (next_runs == 0) error("framing replace: no replace granted in A0 + 1 that does not count");
  if (counted_runs == 0) error("framing replace: no replace counted in A0");
  if (close_offset[0] >= 0 && close_offset[1] >= 0 && close_offset[1] != close_offset[0] + 2)
    error($sformatf("framing replace: U closed K in A0 + %0d after a counting replace and A0 + %0d otherwise, expected one report cycle apart",
                    close_offset[1], close_offset[0]));
  check_event(EVT_UNKNOWN_TOKEN, "UNKNOWN_TOKEN");
  check_state(4);
endtask

task automatic run_race_test(string name, output bit found);
  found = 1;
  case (name)
    "move_feed_race": test_move_feed_race();
    "framing_replace_report": test_framing_replace_report();
    default: found = 0;
  endcase
endtask
