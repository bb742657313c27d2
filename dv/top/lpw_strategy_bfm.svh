// Strategy port driver: sends queued messages beat by beat with idle gaps.
class lpw_strategy_bfm;
  int port;
  lpw_tb_msg_t queue[$];
  lpw_tb_msg_t current;
  bit active;
  int beat;
  int gap_left;
  bit release_stall;
  longint started;  // messages begun, equal to the model's sequence number

  bit valid;
  logic [63:0] data;
  bit last;

  function new(int port_index);
    port = port_index;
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
    release_stall = 0;
    started = 0;
  endfunction

  function bit busy();
    return active || queue.size() != 0;
  endfunction

  function bit stalled();
    return active && current.stall && beat == current.stall_at + 1 && !release_stall;
  endfunction

  // Called once a cycle with the transfer seen in that cycle; sets the outputs for the next one.
  function void advance(bit fired);
    if (fired) begin
      beat++;
      valid = 0;
      if (beat > current.last_at) active = 0;
      else gap_left = current.gaps[beat];
    end else if (valid) begin
      return;
    end
    if (!active && queue.size() != 0) begin
      current = queue.pop_front();
      active = 1;
      beat = 0;
      gap_left = current.gaps[0];
      release_stall = 0;
      started++;
    end
    if (!active) return;
    if (stalled()) return;
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    valid = 1;
    data  = current.beats[beat];
    last  = beat == current.last_at;
  endfunction
endclass
