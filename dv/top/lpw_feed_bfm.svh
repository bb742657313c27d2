// Feed handler: reference price updates with random gaps, honouring tready.
class lpw_feed_bfm;
  lpw_tb_msg_t queue[$];
  lpw_tb_msg_t current;
  bit active;
  int beat;
  int gap_left;
  longint sent;

  // random traffic
  int rate_pct;       // chance in a cycle of queuing an update while the queue is empty
  int unknown_pct;    // updates for instruments not in the table
  int malformed_pct;  // short, long or mistyped messages
  int gap_pct;        // idle cycles between beats
  longint price_low;
  longint price_high;

  bit valid;
  logic [63:0] data;
  bit last;

  function new();
    rate_pct = 0;
    unknown_pct = 10;
    malformed_pct = 0;
    gap_pct = 0;
    price_low = 300;
    price_high = 700;
    flush();
  endfunction

  function void flush();
    queue.delete();
    active = 0;
    valid = 0;
    data = '0;
    last = 0;
    beat = 0;
    gap_left = 0;
    sent = 0;
  endfunction

  function bit busy();
    return active || queue.size() != 0;
  endfunction

  function void push(lpw_tb_msg_t msg);
    queue.push_back(msg);
  endfunction

  function void random_update(int unsigned known[$]);
    lpw_tb_msg_t msg;
    int unsigned instrument;
    longint price;
    int pick;
    pick = $urandom_range(99);
    if (known.size() == 0 || pick < unknown_pct) instrument = 32'hFEED_0000 + $urandom_range(255);
    else instrument = known[$urandom_range(known.size() - 1)];
    price = price_low + longint'($urandom_range(int'(price_high - price_low)));
    msg = make_update(instrument, price);
    if ($urandom_range(99) < malformed_pct) begin
      case ($urandom_range(2))
        0: msg.last_at = 0;
        1: begin
          msg.beats.push_back(64'h0BAD);
          msg.gaps.push_back(0);
          msg.last_at = 2;
        end
        default: msg.beats[0][7:0] = 8'h22;
      endcase
    end
    if (gap_pct != 0) foreach (msg.gaps[b]) msg.gaps[b] = ($urandom_range(99) < gap_pct) ? 1 : 0;
    queue.push_back(msg);
  endfunction

  // Called once a cycle with the transfer seen in that cycle; sets the outputs for the next one.
  function void advance(bit fired);
    if (fired) begin
      beat++;
      valid = 0;
      if (beat > current.last_at) begin
        active = 0;
        sent++;
      end else begin
        gap_left = current.gaps[beat];
      end
    end else if (valid) begin
      return;
    end
    if (!active && queue.size() != 0) begin
      current = queue.pop_front();
      active = 1;
      beat = 0;
      gap_left = current.gaps[0];
    end
    if (!active) return;
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    valid = 1;
    data  = current.beats[beat];
    last  = beat == current.last_at;
  endfunction
endclass
