// Stimulus and expected-value helpers shared by the message-path testbenches.
package msgpath_tb_pkg;

  import lpw_pkg::*;

  // Message shapes the strategies send
  typedef enum int {
    ShapeNew,
    ShapeReplace,
    ShapeCancel,
    ShapeBadType,
    ShapeBadSession,
    ShapeShort,
    ShapeCancelLong,
    ShapeOrderAtThree,
    ShapeOrderEarlyEnd,
    ShapeOrderLong
  } shape_e;

  class tb_msg;
    int             port;
    int             seq;
    shape_e         shape;
    int             len;
    logic    [63:0] beats                                                            [];
    int             gap_beat;  // beat that waits gap_len cycles before it is offered
    int             gap_len;
    // filled in as the message goes through
    longint         h_cycle;
    longint         g_cycle;
    longint         v_cycle;
    bit             granted;
    bit             accept;
    reason_e        reason;
    bit             sent;
    longint         final_valid_cycle;

    function new(int port, int seq);
      this.port = port;
      this.seq = seq;
      this.gap_beat = -1;
      this.gap_len = 0;
      this.granted = 0;
      this.sent = 0;
    endfunction

    function logic [31:0] token();
      return {8'(port), 24'(seq)};
    endfunction

    function logic [7:0] type_byte();
      return beats[0][7:0];
    endfunction

    function logic [7:0] session_byte();
      return beats[0][15:8];
    endfunction
  endclass

  function automatic int pick_weighted(int weights[]);
    int total = 0;
    int draw;
    foreach (weights[i]) total += weights[i];
    draw = int'($urandom_range(total - 1));
    foreach (weights[i]) begin
      if (draw < weights[i]) return i;
      draw -= weights[i];
    end
    return 0;
  endfunction

  // Builds a message of the given shape for a session (ignored for bad sessions)
  function automatic tb_msg make_msg(int port, int seq, shape_e shape, int session);
    tb_msg m = new(port, seq);
    logic [7:0] type_byte;
    logic [7:0] session_byte;
    m.shape = shape;
    session_byte = 8'(session);
    case (shape)
      ShapeNew: begin
        type_byte = MSG_NEW;
        m.len = 8;
      end
      ShapeReplace: begin
        type_byte = MSG_REPLACE;
        m.len = 8;
      end
      ShapeCancel: begin
        type_byte = MSG_CANCEL;
        m.len = 4;
      end
      ShapeBadType: begin
        do type_byte = 8'($urandom); while (type_byte >= 8'd1 && type_byte <= 8'd3);
        m.len = int'($urandom_range(4, 9));
      end
      ShapeBadSession: begin
        type_byte = 8'($urandom_range(1, 3));
        session_byte = 8'($urandom_range(8, 255));
        m.len = (type_byte == MSG_CANCEL) ? 4 : 8;
      end
      ShapeShort: begin
        type_byte = 8'($urandom_range(0, 4));
        m.len = int'($urandom_range(1, 3));
      end
      ShapeCancelLong: begin
        type_byte = MSG_CANCEL;
        m.len = int'($urandom_range(5, 6));
      end
      ShapeOrderAtThree: begin
        type_byte = 8'($urandom_range(1, 2));
        m.len = 4;
      end
      ShapeOrderEarlyEnd: begin
        type_byte = 8'($urandom_range(1, 2));
        m.len = int'($urandom_range(5, 7));
      end
      default: begin
        type_byte = 8'($urandom_range(1, 2));
        m.len = int'($urandom_range(9, 11));
      end
    endcase
    m.beats = new[m.len];
    foreach (m.beats[b]) m.beats[b] = {$urandom, $urandom};
    m.beats[0] = {
      m.token(), 8'($urandom_range(0, 7)), 8'($urandom_range(0, 1)), session_byte, type_byte
    };
    return m;
  endfunction

  // Header-time outcome, written from the message rules
  function automatic reason_e ingress_reason(tb_msg m);
    msg_kind_e kind;
    kind = kind_of(m.type_byte());
    if (m.len < 4) return RSN_FRAMING;
    if (kind == KIND_INVALID) return RSN_BAD_TYPE;
    if (kind == KIND_CANCEL && m.len != 4) return RSN_FRAMING;
    if (kind != KIND_CANCEL && m.len == 4) return RSN_FRAMING;
    if (m.session_byte() >= 8) return RSN_BAD_SESSION;
    return RSN_ACCEPT;
  endfunction

  // Header as staged, with beats the message never sent read as zero
  function automatic order_hdr_t staged_header(tb_msg m);
    logic [255:0] bits = '0;
    for (int b = 0; b < 4; b++) begin
      if (b < m.len) bits[64*b+:64] = m.beats[b];
    end
    return order_hdr_t'(bits);
  endfunction

  // Index of the beat that completes the header
  function automatic int header_last_beat(tb_msg m);
    return (m.len < 4) ? m.len - 1 : 3;
  endfunction

  // One strategy port's stimulus: the message on offer and its next beat
  class port_stim;
    tb_msg current;
    int beat;
    int gap_left;
    bit presenting;

    function new();
      flush();
    endfunction

    function void flush();
      current = null;
      beat = 0;
      gap_left = 0;
      presenting = 1'b0;
    endfunction

    function void load(tb_msg m, int gap);
      current = m;
      beat = 0;
      gap_left = gap;
    endfunction

    // Offers the next beat once any gap has passed
    function void offer(int valid_percent);
      if (presenting || current == null) return;
      if (gap_left > 0) gap_left--;
      else if (int'($urandom_range(0, 99)) < valid_percent) presenting = 1'b1;
    endfunction

    function logic [63:0] data();
      return current.beats[beat];
    endfunction

    function bit last();
      return presenting && (beat == current.len - 1);
    endfunction

    function bit header_beat();
      return beat == header_last_beat(current);
    endfunction

    // Takes the offered beat and returns the message once its last beat is gone
    function tb_msg take();
      tb_msg m = current;
      presenting = 1'b0;
      beat++;
      if (beat == m.len) begin
        current = null;
        return m;
      end
      if (beat == m.gap_beat) gap_left = m.gap_len;
      return null;
    endfunction
  endclass

  // Resets in mid-traffic: two at drawn cycles, more at random, each held a few cycles
  class reset_plan;
    longint at[2];

    function new();
      at[0] = longint'($urandom_range(300, 1200));
      at[1] = longint'($urandom_range(1500, 2500));
    endfunction

    function bit starts(longint cycle);
      return cycle == at[0] || cycle == at[1] || $urandom_range(0, 2999) == 0;
    endfunction

    function bit ends(longint cycle);
      return cycle > 3 && $urandom_range(0, 2) == 0;
    endfunction
  endclass

endpackage
