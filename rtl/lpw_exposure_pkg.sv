// Types and forwarding helpers shared by the exposure store modules.
package lpw_exposure_pkg;

  import lpw_pkg::*;

  // STATE WORDS
  localparam int unsigned NumWords = 4;  // long, short, credit, firm
  localparam int unsigned WLong = 0;
  localparam int unsigned WShort = 1;
  localparam int unsigned WCredit = 2;
  localparam int unsigned WFirm = 3;

  // Macro groups of the full-size tables. They fix the read latency in every build.
  localparam int unsigned TagGroups = 2;
  localparam int unsigned StateGroups = 8;
  localparam int unsigned TagLatency = ram_read_latency(TagGroups);
  localparam int unsigned StateLatency = ram_read_latency(StateGroups);
  localparam int unsigned AcctLatency = ram_read_latency(1);

  // TYPES
  typedef enum logic [1:0] {
    CLS_ORDER  = 2'd0,
    CLS_REPORT = 2'd1,
    CLS_READ   = 2'd2
  } cls_e;

  // The valid bits of a set live in its state word, so the tag RAMs hold
  // keys only and are written one way at a time.
  typedef struct packed {
    logic [PosWays-1:0] valid;
    position_state_t [PosWays-1:0] pos;
  } state_set_t;

  typedef struct packed {
    logic [63:0] rate_tat;
    logic signed [WordW-1:0] credit;
  } acct_state_t;

  // Identity of an op in the loop. The set and account take the full-size
  // widths, and a smaller build keeps their upper bits at zero.
  typedef struct packed {
    logic valid;
    cls_e cls;
    logic new_pos;  // position found by tag, allocated on accept
    logic pos;
    logic [PosSetW-1:0] set;
    logic [PosWayW-1:0] way;
    position_tag_t tag;
    logic acct;
    logic [AccountW-1:0] account;
    logic side;
    logic ends;
    logic [QtyW-1:0] own_dec;
    logic [QtyW-1:0] other_dec;
    logic [WordW-2:0] credit_dec;
    tbl_id_e rb_table;
    logic [SessionW-1:0] rb_session;
  } op_id_t;

  // Tag write of an accepted new order
  typedef struct packed {
    logic valid;
    logic [PosSetW-1:0] set;
    logic [PosWayW-1:0] way;
    position_tag_t tag;
  } tag_write_t;

  // Op between its state request and serializer cycle 1
  typedef struct packed {
    op_id_t id;
    logic [PosWays-1:0] match;  // ways whose tag equals the key, with every tag write merged
    logic [5:1] state_hit;  // key compares against the result registers, made a cycle early
    logic [4:1] acct_hit;
  } rd_stage_t;

  // Serializer cycle 2 entry
  typedef struct packed {
    op_id_t id;
    logic way_ok;
    logic [PosWayW-1:0] way;
    logic use_d0_own;  // a replace that does not raise its quantity
    logic [31:0] dn_hi;  // N' - N, high half without the borrow
    logic dn_borrow;
    state_set_t base_set;
    acct_state_t base_acct;
    logic signed [WordW-1:0] base_firm;
    logic [1:0][NumWords-1:0][31:0] base_lo;  // [candidate][word]
    logic [1:0][NumWords-1:0][33:0] sum1;
    logic [1:0][NumWords-1:0][34:0] chk1;
    logic [1:0][NumWords-1:0][32:0] chk0;
    logic [NumWords-1:0][33:0] delta_hi;  // both delta terms, high halves
    logic [NumWords-1:0][34:0] margin_hi;  // both delta terms and the inverted limit, high halves
    logic [NumWords-1:0][31:0] lim_hi;
    logic [1:0][31:0] dec_hi;  // [long, short] inverted decrement of a report, high half
    logic [NumWords-1:0] chk_en;
    logic fwd_set;  // the op ahead writes this op's set
    logic [NumWords-1:0] fwd_word;  // the op ahead writes this op's word
    logic [NumWords-1:0][31:0] own_hi;  // high halves as left by the ops before the op ahead
    logic [1:0][1:0] dec_lo_eq;  // [candidate][long, short] a report takes the low half to zero
  } s2_t;

  // Resolved result after serializer cycle 2
  typedef struct packed {
    op_id_t id;
    logic accept;
    logic writes;
    logic [NumWords-1:0] sel;  // the op took its computed value, not the alternative
    logic [NumWords-1:0][31:0] new_hi;  // high halves of the words the op wrote
    state_set_t pset;
    acct_state_t acct;
    logic signed [WordW-1:0] firm;
    logic [PosWayW-1:0] way;
  } res_t;

  // HELPERS
  // Applies one tag write to the match vector of a key
  function automatic logic [PosWays-1:0] tag_merge(
      input logic [PosWays-1:0] match, input tag_write_t write, input logic [PosSetW-1:0] set,
      input position_tag_t key);
    logic [PosWays-1:0] m;
    m = match;
    if (write.valid && write.set == set) m[write.way] = write.tag == key;
    return m;
  endfunction

  function automatic logic [33:0] sext34(input logic [31:0] value);
    return {{2{value[31]}}, value};
  endfunction

  // The helpers read a few fields of the result and the op
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_set(input res_t w, input op_id_t id);
    return w.id.valid && w.id.pos && id.pos && w.id.set == id.set;
  endfunction

  function automatic logic same_acct(input res_t w, input op_id_t id);
    return w.id.valid && w.id.acct && id.acct && w.id.account == id.account;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
