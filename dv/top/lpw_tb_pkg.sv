// Testbench types, model imports and bus-functional models.
package lpw_tb_pkg;

  import lpw_pkg::*;

  // MODEL
  import "DPI-C" function void lpw_model_create(
    int accounts,
    int inst_buckets,
    int pos_sets,
    int idx_buckets,
    int records
  );
  import "DPI-C" function void lpw_model_set_option(
    string name,
    int value
  );
  import "DPI-C" function void lpw_model_reset();
  import "DPI-C" function void lpw_model_start(longint cycle);
  import "DPI-C" function int lpw_model_started();
  import "DPI-C" function void lpw_model_strat_beat(
    longint cycle,
    int port,
    longint data,
    int last
  );
  import "DPI-C" function void lpw_model_rpt_beat(
    longint cycle,
    int port,
    longint data,
    int last
  );
  import "DPI-C" function void lpw_model_reg_write(
    int addr,
    int data
  );
  import "DPI-C" function void lpw_model_last_valid(
    int port,
    longint seq,
    longint cycle
  );
  import "DPI-C" function void lpw_model_mark_stalled(int port);
  import "DPI-C" function void lpw_model_step(
    longint cycle,
    longint time_ns,
    int rej_tready,
    int aud_tready,
    int kill_global,
    int kill_sessions
  );
  import "DPI-C" function int lpw_model_rej_pop(
    int port,
    output longint beat0,
    output longint beat1,
    output longint valid_cycle,
    output int loose
  );
  import "DPI-C" function int lpw_model_aud_pop(
    output longint beat0,
    output longint beat1,
    output int beats,
    output longint valid_cycle
  );
  import "DPI-C" function int lpw_model_egress_pop(
    output int port,
    output int lane,
    output longint seq,
    output int beats,
    output int aborted,
    output int accepted,
    output int stalled,
    output int cut,
    output longint first_in,
    output longint header_cycle,
    output longint grant_cycle,
    output longint verdict_cycle,
    output int waited
  );
  import "DPI-C" function longint lpw_model_egress_beat(int index);
  import "DPI-C" function int lpw_model_verdict_pop(
    output int port,
    output longint seq,
    output int kind,
    output int reason,
    output int accept,
    output longint header_cycle,
    output longint first_cycle,
    output longint grant_cycle,
    output longint verdict_cycle,
    output int waited,
    output int token,
    output int drop_beats
  );
  import "DPI-C" function longint lpw_model_credit(int account);
  import "DPI-C" function longint lpw_model_firm();
  import "DPI-C" function int lpw_model_live_orders();
  import "DPI-C" function int lpw_model_open_orders();
  import "DPI-C" function int lpw_model_idle();
  import "DPI-C" function int lpw_model_mode(int account);
  import "DPI-C" function longint lpw_model_reject_count(int reason);
  import "DPI-C" function int lpw_model_abort_level(int port);
  import "DPI-C" function longint lpw_model_abort_cycle(int port, longint seq);
  import "DPI-C" function longint lpw_model_event_count(int event_code);
  import "DPI-C" function longint lpw_model_stat(int which);
  import "DPI-C" function int lpw_model_position(
    int index,
    output longint long_q,
    output longint short_q,
    output int live,
    output int account,
    output int instrument
  );
  import "DPI-C" function int lpw_model_find_position(
    int account,
    int instrument
  );
  import "DPI-C" function int lpw_model_live_token_on(
    int port,
    int session,
    int pick,
    output int token,
    output int side,
    output int instrument,
    output int qty,
    output int filled,
    output int pending
  );
  import "DPI-C" function int lpw_model_live_token(
    int port,
    int pick,
    output int token,
    output int session,
    output int side,
    output int instrument,
    output int qty,
    output int filled,
    output int pending
  );
  import "DPI-C" function string lpw_model_walker_cancel(
    int lane,
    int beats,
    longint beat0,
    longint beat1,
    longint beat2,
    longint beat3
  );
  import "DPI-C" function string lpw_model_walker_done();
  import "DPI-C" function int lpw_model_walker_open();
  import "DPI-C" function longint lpw_model_kill_event();
  import "DPI-C" function int lpw_model_walker_target(
    int session,
    int token
  );
  import "DPI-C" function int lpw_model_walker_race_pop(
    output int port,
    output longint seq,
    output int token
  );
  import "DPI-C" function void lpw_model_walker_race_settle(
    int port,
    longint seq,
    int session,
    int token,
    int rejected
  );
  import "DPI-C" function string lpw_model_walker_error();
  import "DPI-C" function longint lpw_model_walker_stat(int which);
  import "DPI-C" function int lpw_model_record_session(int ptr);
  import "DPI-C" function void lpw_model_ref_beat(
    longint cycle,
    longint data,
    int last
  );
  import "DPI-C" function int lpw_model_ref_ready();
  import "DPI-C" function longint lpw_model_account_tat(int account);
  import "DPI-C" function longint lpw_model_session_tat(int session);
  import "DPI-C" function int lpw_model_refprice(
    int slot,
    output longint price
  );
  import "DPI-C" function int lpw_model_inst_slot(int slot);
  import "DPI-C" function longint lpw_model_ring_stat(int which);
  import "DPI-C" function string lpw_model_error();
  import "DPI-C" function string lpw_model_invariants();
  import "DPI-C" function int lpw_model_inst_hash(int instrument);
  import "DPI-C" function int lpw_model_pos_hash(
    int instrument,
    int account
  );
  import "DPI-C" function int lpw_model_token_hash(
    int token,
    int session
  );

  // MESSAGE BUILDING
  typedef struct {
    logic [63:0] beats[$];
    int          last_at;   // beat that carries tlast
    int          gaps[$];   // idle cycles before each beat
    bit          stall;     // hold the tail after beat stall_at until released
    int          stall_at;
  } lpw_tb_msg_t;

  function automatic logic [63:0] beat0_of(logic [7:0] msg_type, logic [7:0] session,
                                           logic [7:0] side, logic [7:0] order_type,
                                           logic [31:0] token);
    return {token, order_type, side, session, msg_type};
  endfunction

  function automatic lpw_tb_msg_t make_order(logic [7:0] msg_type, logic [7:0] session,
                                             logic [7:0] side, logic [7:0] order_type,
                                             logic [31:0] token, logic [31:0] instrument,
                                             logic [31:0] qty, longint price, logic [63:0] client);
    lpw_tb_msg_t msg;
    int beats;
    beats = (msg_type == MSG_CANCEL) ? 4 : ((msg_type == MSG_NEW || msg_type == MSG_REPLACE) ? 8 :
                                            4);
    msg.beats.push_back(beat0_of(msg_type, session, side, order_type, token));
    msg.beats.push_back({qty, instrument});
    msg.beats.push_back(price);
    msg.beats.push_back(client);
    for (int b = 4; b < beats; b++) msg.beats.push_back({client[31:0], 32'(b)});
    msg.last_at = beats - 1;
    for (int b = 0; b < beats; b++) msg.gaps.push_back(0);
    msg.stall = 0;
    msg.stall_at = 0;
    return msg;
  endfunction

  function automatic lpw_tb_msg_t make_update(logic [31:0] instrument, longint price);
    lpw_tb_msg_t msg;
    msg.beats.push_back({instrument, 24'h0, RefPriceMsgType});
    msg.beats.push_back(price);
    msg.gaps.push_back(0);
    msg.gaps.push_back(0);
    msg.last_at = 1;
    msg.stall = 0;
    msg.stall_at = 0;
    return msg;
  endfunction

  function automatic logic [63:0] report_beat0(logic [7:0] rpt_type, logic [7:0] session,
                                               logic [7:0] rejected_type, logic [31:0] token);
    return {token, 8'd0, rejected_type, session, rpt_type};
  endfunction

  // Instrument attributes as software writes them
  typedef struct {
    int unsigned id;
    int          lot;           // lot size, any positive value
    bit          restricted;
    int          collar_mode;
    int unsigned collar_ticks;
    int unsigned collar_frac;
    bit          ref_valid;
    longint      ref_price;
  } lpw_tb_inst_t;

  // 32-bit modular inverse of an odd number by Newton iteration
  function automatic int unsigned odd_inverse(int unsigned odd);
    int unsigned x;
    x = odd;
    for (int i = 0; i < 5; i++) x = x * (32'd2 - odd * x);
    return x;
  endfunction

  // Expected message on a session lane
  class lpw_egress_exp;
    int port;
    int lane;
    longint seq;
    logic [63:0] beats[$];
    bit abort;
    bit accepted;
    bit stalled;
    bit cut;
    longint first_in;
    longint header_cycle;
    longint grant_cycle;
    longint verdict_cycle;
    int waited;
  endclass

  `include "lpw_strategy_bfm.svh"
  `include "lpw_session_bfm.svh"
  `include "lpw_axil_bfm.svh"
  `include "lpw_feed_bfm.svh"
  `include "lpw_tb_soft.svh"

endpackage
