// Exchange session: lane sink with backpressure, order book and report driver.
class lpw_session_bfm;
  typedef struct {
    int unsigned qty;
    int unsigned filled;
    int unsigned new_qty;
    bit          replace_open;
  } book_entry_t;

  typedef struct {
    longint      due;
    logic [63:0] beats[$];
    int          last_at;
  } report_t;

  int                 session;

  // lane sink
  int                 ready_pct;
  int                 ready_run;  // cycles left in the current ready or stall run
  bit                 ready;
  logic        [63:0] rx_beats                                                    [$];
  bit                 rx_open;
  longint             rx_first_valid;
  longint             rx_last_valid;
  longint             rx_body_end;
  bit                 rx_user;

  // exchange behaviour
  book_entry_t        book[int unsigned];
  report_t            pending                                                     [$];
  int                 delay_max;
  int                 fill_pct;
  int                 reject_pct;
  int                 unsol_pct;
  int                 noise_pct;  // reports for unknown tokens
  bit                 answer;  // answer forwarded orders
  bit                 paused;  // hold the report stream

  // walker cancels
  bit                 walker_answer;  // answer each walker cancel as it arrives
  int                 walker_reject_pct;  // share answered with an exchange reject
  longint             walker_cancels;

  // report driver
  report_t            current;
  bit                 rpt_active;
  int                 rpt_beat;
  bit                 rpt_valid;
  logic        [63:0] rpt_data;
  bit                 rpt_last;
  int                 gap_pct;
  longint             reports_sent;

  function new(int index);
    session = index;
    ready_pct = 100;
    delay_max = 40;
    fill_pct = 60;
    reject_pct = 4;
    unsol_pct = 4;
    noise_pct = 0;
    gap_pct = 0;
    answer = 1;
    walker_answer = 1;
    walker_reject_pct = 0;
    flush();
  endfunction

  function void flush();
    book.delete();
    pending.delete();
    rx_beats.delete();
    rx_open = 0;
    rx_last_valid = -1;
    rpt_active = 0;
    rpt_valid = 0;
    rpt_last = 0;
    rpt_data = '0;
    ready = 0;
    ready_run = 0;
    paused = 0;
    reports_sent = 0;
    walker_cancels = 0;
  endfunction

  function bit busy();
    return rpt_active || pending.size() != 0;
  endfunction

  // Lane side: returns 1 when a message has ended in this cycle.
  function bit lane_cycle(bit tvalid, logic [63:0] tdata, bit tlast, bit tuser, longint cycle);
    bit done;
    done = 0;
    if (tvalid && !rx_open) begin
      rx_open = 1;
      rx_first_valid = cycle;
      rx_beats.delete();
    end
    if (tvalid && tlast && rx_last_valid < rx_first_valid) rx_last_valid = cycle;
    if (tvalid && ready) begin
      rx_beats.push_back(tdata);
      if (tlast) begin
        rx_user = tuser;
        rx_open = 0;
        done = 1;
      end else begin
        rx_body_end = cycle;
      end
    end
    return done;
  endfunction

  function void next_ready();
    if (ready_run > 0) begin
      ready_run--;
      return;
    end
    if ($urandom_range(99) < ready_pct) begin
      ready = 1;
      ready_run = $urandom_range(8);
    end else begin
      ready = 0;
      ready_run = $urandom_range(6);
    end
  endfunction

  function void push_report(longint due, logic [7:0] rpt_type, logic [7:0] rejected_type,
                            logic [31:0] token, logic [31:0] qty);
    report_t r;
    r.due = due;
    r.beats.push_back(report_beat0(rpt_type, 8'(session), rejected_type, token));
    r.beats.push_back({32'h0, qty});
    r.beats.push_back(64'd100);
    r.beats.push_back({32'h5e55, 32'(session)});
    r.last_at = 3;
    pending.push_back(r);
  endfunction

  // Answer an order that reached the session unaborted.
  function void on_order(logic [63:0] beats[$], longint now);
    logic [7:0] msg_type;
    logic [31:0] token;
    int unsigned qty;
    longint due;
    int pick;
    if (!answer || beats.size() < 2) return;
    msg_type = beats[0][7:0];
    token = beats[0][63:32];
    qty = beats[1][63:32];
    due = now + 1 + $urandom_range(delay_max);
    pick = $urandom_range(99);
    case (msg_type)
      MSG_NEW: begin
        book_entry_t e;
        e.qty = qty;
        e.filled = 0;
        e.new_qty = 0;
        e.replace_open = 0;
        if (pick < reject_pct) begin
          push_report(due, RPT_EXCH_REJECT, MSG_NEW, token, 0);
        end else if (pick < reject_pct + unsol_pct) begin
          push_report(due, RPT_UNSOL_CANCEL, 0, token, 0);
        end else begin
          book[token] = e;
          if ($urandom_range(99) < fill_pct && qty != 0) begin
            int unsigned part;
            part = (qty > 1 && $urandom_range(1)) ? qty / 2 : qty;
            push_report(due, RPT_FILL, 0, token, part);
            book[token].filled = part;
            if (part == qty) book.delete(token);
          end
        end
      end
      MSG_REPLACE: begin
        if (book.exists(token) && pick < 80) begin
          push_report(due, RPT_REPLACE_ACK, 0, token, 0);
          book[token].qty = qty;
          if (qty <= book[token].filled) book.delete(token);
        end else begin
          push_report(due, RPT_EXCH_REJECT, MSG_REPLACE, token, 0);
        end
      end
      MSG_CANCEL: begin
        if (book.exists(token) && pick < 90) begin
          push_report(due, RPT_CANCEL_ACK, 0, token, 0);
          book.delete(token);
        end else begin
          push_report(due, RPT_EXCH_REJECT, MSG_CANCEL, token, 0);
        end
      end
      default: ;
    endcase
    if ($urandom_range(99) < noise_pct) begin
      push_report(due, RPT_FILL, 0, $urandom(), 1);
    end
  endfunction

  // Answer a walker cancel in the next cycle, so acks run at the report port's full rate.
  function void on_walker_cancel(logic [31:0] token, longint now);
    walker_cancels++;
    if (!walker_answer) return;
    if ($urandom_range(99) < walker_reject_pct) begin
      push_report(now + 1, RPT_EXCH_REJECT, MSG_CANCEL, token, 0);
    end else begin
      push_report(now + 1, RPT_CANCEL_ACK, 0, token, 0);
      if (book.exists(token)) book.delete(token);
    end
  endfunction

  // Fill some resting order now and then, so the book drains.
  function void background_fill(longint now);
    int unsigned keys  [$];
    int unsigned token;
    if (!answer || book.num() == 0) return;
    foreach (book[k]) keys.push_back(k);
    token = keys[$urandom_range(keys.size()-1)];
    if (book[token].qty > book[token].filled) begin
      int unsigned left;
      left = book[token].qty - book[token].filled;
      push_report(now + 1, RPT_FILL, 0, token, left);
    end
    book.delete(token);
  endfunction

  // Report side: called with the transfer of this cycle, sets the outputs for the next.
  function void report_advance(bit fired, longint now);
    if (fired) begin
      rpt_beat++;
      rpt_valid = 0;
      if (rpt_beat > current.last_at) begin
        rpt_active = 0;
        reports_sent++;
      end
    end else if (rpt_valid) begin
      return;
    end
    if (!rpt_active && !paused && pending.size() != 0 && pending[0].due <= now) begin
      current = pending.pop_front();
      rpt_active = 1;
      rpt_beat = 0;
    end
    if (!rpt_active) return;
    if (gap_pct != 0 && $urandom_range(99) < gap_pct) return;
    rpt_valid = 1;
    rpt_data  = current.beats[rpt_beat];
    rpt_last  = rpt_beat == current.last_at;
  endfunction
endclass
