// Shared types, field layouts, reason codes and sizes of the risk gate.
package lpw_pkg;

  // SIZES
  // Full-size defaults. Modules take these as parameters so that small builds run the same RTL.
  localparam int unsigned NumPorts = 8;  // strategy ports
  localparam int unsigned NumSessions = 8;  // exchange sessions
  localparam int unsigned NumAccounts = 512;
  localparam int unsigned InstBuckets = 4096;  // per way, two ways, two slots a bucket
  localparam int unsigned InstSlots = 2;
  localparam int unsigned PosSets = 4096;
  localparam int unsigned PosWays = 4;
  localparam int unsigned IdxBuckets = 4096;  // per sub-table, two sub-tables
  localparam int unsigned IdxSlots = 8;
  localparam int unsigned NumRecords = 32768;
  localparam int unsigned InitCycles = 4096;  // largest swept table depth in words
  localparam int unsigned RejFifoDepth = 8;  // reject messages per port
  localparam int unsigned AuditDepth = 32;  // audit records
  localparam int unsigned VoqDepth = 8;  // beats per (port, session) payload queue
  localparam int unsigned VoqMsgs = 32;  // messages per port payload buffer
  localparam int unsigned LateSlack = 4;  // late aborts a port may hold and still take a message
  localparam int unsigned ReleaseDepth = 4;  // internal releases waiting for a report cycle
  localparam int unsigned CancelQueueDepth = 16;  // walker cancels per lane
  localparam int unsigned WalkerQueueDepth = 4;  // walker cancels per lane ahead of egress
  localparam int unsigned WalkerBanks = 8;  // walker view banks, one macro group each

  // Index widths are fixed at full size. Small builds use the low bits.
  localparam int unsigned PortW = 3;
  localparam int unsigned SessionW = 3;
  localparam int unsigned AccountW = 9;
  localparam int unsigned InstBucketW = 12;
  localparam int unsigned InstSlotW = 14;  // way, bucket, slot
  localparam int unsigned PosSetW = 12;
  localparam int unsigned PosWayW = 2;
  localparam int unsigned PosIdxW = PosSetW + PosWayW;
  localparam int unsigned IdxBucketW = 12;
  localparam int unsigned IdxSlotW = 3;
  localparam int unsigned RecPtrW = 15;
  localparam int unsigned ReasonW = 6;
  localparam int unsigned CountW = 32;  // statistics counters

  // Data widths
  localparam int unsigned TokenW = 32;
  localparam int unsigned InstIdW = 32;
  localparam int unsigned QtyW = 32;
  localparam int unsigned PriceW = 64;
  localparam int unsigned WordW = 64;  // exposure state words
  localparam int unsigned TimeW = 64;
  localparam int unsigned BeatW = 64;

  localparam logic signed [WordW-1:0] WordMax = {1'b0, {(WordW - 1) {1'b1}}};
  localparam logic signed [WordW-1:0] WordMin = {1'b1, {(WordW - 1) {1'b0}}};

  // MESSAGE TYPES
  typedef enum logic [7:0] {
    MSG_NEW     = 8'h01,
    MSG_REPLACE = 8'h02,
    MSG_CANCEL  = 8'h03
  } msg_type_e;

  // message kind as carried through the pipeline and the audit record
  typedef enum logic [1:0] {
    KIND_INVALID = 2'd0,
    KIND_NEW     = 2'd1,
    KIND_REPLACE = 2'd2,
    KIND_CANCEL  = 2'd3
  } msg_kind_e;

  typedef enum logic [7:0] {
    RPT_FILL         = 8'h11,
    RPT_CANCEL_ACK   = 8'h12,
    RPT_REPLACE_ACK  = 8'h13,
    RPT_EXCH_REJECT  = 8'h14,
    RPT_UNSOL_CANCEL = 8'h15
  } rpt_type_e;

  localparam logic [7:0] RejectMsgType = 8'h04;
  localparam logic [7:0] RefPriceMsgType = 8'h21;

  localparam int unsigned NewBeats = 8;
  localparam int unsigned ReplaceBeats = 8;
  localparam int unsigned CancelBeats = 4;
  localparam int unsigned HeaderBeats = 4;
  localparam int unsigned ReportBeats = 4;
  localparam int unsigned RefPriceBeats = 2;
  localparam int unsigned RejectBeats = 2;

  typedef enum logic [7:0] {
    SIDE_BUY  = 8'd0,
    SIDE_SELL = 8'd1
  } side_e;

  localparam int unsigned NumOrderTypes = 8;

  // REASON CODES
  // A lower code has priority over a higher one, except that ACCOUNT_UNSETTLED
  // ranks between POSITION_SET_FULL and OVERFLOW.
  typedef enum logic [ReasonW-1:0] {
    RSN_ACCEPT               = 6'd0,
    // framing group
    RSN_FRAMING              = 6'd1,
    RSN_BAD_TYPE             = 6'd2,
    RSN_BAD_SESSION          = 6'd3,
    RSN_SESSION_DISABLED     = 6'd4,
    // fail closed, kill and mode
    RSN_FAIL_CLOSED          = 6'd5,
    RSN_KILL_GLOBAL          = 6'd6,
    RSN_KILL_SESSION         = 6'd7,
    RSN_KILL_ACCOUNT         = 6'd8,
    RSN_DRAIN                = 6'd9,
    // static checks, waived in monitor mode
    RSN_QTY_ZERO             = 6'd10,
    RSN_QTY_MAX              = 6'd11,
    RSN_LOT_SIZE             = 6'd12,
    RSN_NOTIONAL             = 6'd13,
    RSN_COLLAR               = 6'd14,
    RSN_NO_REF_PRICE         = 6'd15,
    RSN_RESTRICTED           = 6'd16,
    RSN_SIDE_NOT_PERMITTED   = 6'd17,
    RSN_TYPE_NOT_PERMITTED   = 6'd18,
    // structural checks
    RSN_UNKNOWN_INSTRUMENT   = 6'd19,
    RSN_UNKNOWN_TOKEN        = 6'd20,
    RSN_NOT_OWNER            = 6'd21,
    RSN_REPLACE_MISMATCH     = 6'd22,
    RSN_REPLACE_PENDING      = 6'd23,
    RSN_CANCEL_PENDING       = 6'd24,
    RSN_REPLACE_HELD         = 6'd25,
    RSN_REPLACE_BELOW_FILLED = 6'd26,
    RSN_DUP_TOKEN            = 6'd27,
    RSN_INDEX_FULL           = 6'd28,
    RSN_RECORDS_FULL         = 6'd29,
    RSN_POSITION_SET_FULL    = 6'd30,
    RSN_OVERFLOW             = 6'd31,
    // limits, waived in monitor mode
    RSN_POSITION_LIMIT       = 6'd32,
    RSN_CREDIT_LIMIT         = 6'd33,
    RSN_FIRM_LIMIT           = 6'd34,
    RSN_RATE_SESSION         = 6'd35,
    RSN_RATE_ACCOUNT         = 6'd36,
    // after accept
    RSN_LATE_ABORT           = 6'd37,
    // structural, ranked after POSITION_SET_FULL
    RSN_ACCOUNT_UNSETTLED    = 6'd38
  } reason_e;

  localparam int unsigned NumReasons = 39;

  function automatic logic reason_is_waivable(reason_e r);
    return (r >= RSN_QTY_ZERO && r <= RSN_TYPE_NOT_PERMITTED) ||
           (r >= RSN_POSITION_LIMIT && r <= RSN_FIRM_LIMIT) || r == RSN_RATE_ACCOUNT;
  endfunction

  // ACCOUNT MODES
  typedef enum logic [1:0] {
    MODE_ENFORCE = 2'd0,
    MODE_MONITOR = 2'd1,
    MODE_DRAIN   = 2'd2,
    MODE_KILLED  = 2'd3
  } mode_e;

  // COLLAR MODES
  typedef enum logic [1:0] {
    COLLAR_OFF      = 2'd0,
    COLLAR_TICKS    = 2'd1,
    COLLAR_FRACTION = 2'd2
  } collar_mode_e;

  // WIRE FORMATS
  // Strategy message header, beats 0 to 3. Beat 0 is the low 64 bits.
  typedef struct packed {
    logic [63:0] client_data;  // beat 3
    logic signed [PriceW-1:0] price;  // beat 2
    logic [QtyW-1:0] quantity;  // beat 1
    logic [InstIdW-1:0] instrument;
    logic [TokenW-1:0] token;  // beat 0
    logic [7:0] order_type;
    logic [7:0] side;
    logic [7:0] session;
    logic [7:0] msg_type;
  } order_hdr_t;

  // Execution report, beats 0 to 3
  typedef struct packed {
    logic [63:0] opaque3;  // beat 3
    logic signed [PriceW-1:0] fill_price;  // beat 2
    logic [31:0] opaque1;  // beat 1
    logic [QtyW-1:0] fill_qty;
    logic [TokenW-1:0] token;  // beat 0
    logic [7:0] reserved0;
    logic [7:0] rejected_type;
    logic [7:0] session;
    logic [7:0] rpt_type;
  } report_msg_t;

  // Reject to a strategy, beats 0 and 1
  typedef struct packed {
    logic [TimeW-1:0] time_ns;  // beat 1
    logic [TokenW-1:0] token;  // beat 0
    logic [7:0] msg_type;
    logic [1:0] reserved;
    logic [ReasonW-1:0] reason;
    logic [7:0] session;
    logic [7:0] reject_type;
  } reject_msg_t;

  // Reference price update, beats 0 and 1
  typedef struct packed {
    logic signed [PriceW-1:0] price;  // beat 1
    logic [InstIdW-1:0] instrument;  // beat 0
    logic [23:0] reserved;
    logic [7:0] msg_type;
  } refprice_msg_t;

  // Audit records. Beat 0 of every record starts with the time and the record type.
  typedef enum logic [1:0] {
    AUD_VERDICT     = 2'd1,
    AUD_FAIL_CLOSED = 2'd2,
    AUD_TIME_BASE   = 2'd3
  } audit_type_e;

  typedef struct packed {
    logic [TokenW-1:0] token;
    msg_kind_e kind;
    logic [ReasonW-1:0] reason;
    logic [SessionW-1:0] session;
    logic [PortW-1:0] port;
    audit_type_e rec_type;
    logic [15:0] time16;
  } audit_beat0_t;

  typedef struct packed {
    logic accept;
    logic [WordW-2:0] credit_used;
  } audit_beat1_t;

  // TABLE ENTRIES
  // Instrument slot, also the indirect access layout (data word 0 holds the low 32 bits)
  typedef struct packed {
    logic [31:0] collar_ticks;
    logic [31:0] lot_max;
    logic [31:0] lot_inv;
    logic [15:0] collar_frac;  // fraction of the reference price, Q0.16
    logic [6:0] reserved;
    logic [4:0] lot_shift;
    collar_mode_e collar_mode;
    logic restricted;
    logic valid;
    logic [InstIdW-1:0] instrument;
  } inst_entry_t;

  typedef struct packed {
    logic valid;
    logic signed [PriceW-1:0] price;
  } refprice_entry_t;

  // Session configuration, indexed by port * NumSessions + session
  typedef struct packed {
    logic enable;
    logic [AccountW-1:0] account;
  } session_cfg_t;

  // Account limits, banked
  typedef struct packed {
    logic [31:0] rate_burst;  // rate bucket tolerance, ns
    logic [31:0] rate_interval;  // rate bucket emission interval, ns (0 = off)
    logic [15:0] reserved_high;
    logic [NumOrderTypes-1:0] type_allow;
    logic [5:0] reserved;
    logic sell_allow;
    logic buy_allow;
    logic [QtyW-1:0] max_qty;
    logic signed [WordW-1:0] min_notional;
    logic signed [WordW-1:0] max_notional;
    logic signed [WordW-1:0] short_limit;
    logic signed [WordW-1:0] long_limit;
    logic signed [WordW-1:0] credit_limit;
  } account_limits_t;

  // Session rate parameters, banked
  typedef struct packed {
    logic [31:0] rate_burst;
    logic [31:0] rate_interval;
  } session_rate_t;

  // Position state word set
  typedef struct packed {
    logic [15:0] live;
    logic signed [WordW-1:0] short_q;
    logic signed [WordW-1:0] long_q;
  } position_state_t;

  typedef struct packed {
    logic [AccountW-1:0] account;
    logic [InstIdW-1:0]  instrument;
  } position_tag_t;

  // Order record
  typedef enum logic [1:0] {
    REC_FREE   = 2'd0,
    REC_LIVE   = 2'd1,
    REC_ENDING = 2'd2   // closed, exposure released, waiting for answers
  } rec_state_e;

  typedef struct packed {
    rec_state_e state;
    logic replace_pending;
    logic cancel_pending;
    logic [PortW-1:0] owner;
    logic [SessionW-1:0] session;
    logic [TokenW-1:0] token;
    logic [AccountW-1:0] account;
    logic [PosSetW-1:0] pos_set;
    logic [PosWayW-1:0] pos_way;
    logic [InstIdW-1:0] instrument;
    logic side;  // 0 buy, 1 sell
    logic [2:0] order_type;
    logic [QtyW-1:0] qty;  // current terms
    logic [WordW-2:0] notional_res;  // credit reservation of the current terms
    logic [QtyW-1:0] new_qty;  // pending replace terms
    logic [WordW-2:0] new_notional_res;
    logic [QtyW-1:0] filled;
  } order_record_t;

  // Walker view entry
  typedef struct packed {
    logic live;
    logic order_bit;  // order-side half of the cancel pending pair
    logic [SessionW-1:0] session;
    logic [AccountW-1:0] account;
    logic [TokenW-1:0] token;
  } walker_entry_t;

  // Record write as the walker sees it, in the cycle it lands
  typedef struct packed {
    logic valid;
    logic alloc;  // new order
    logic [RecPtrW-1:0] ptr;
    logic live;
    logic order_bit;  // cancel pending XOR the walker bit
    logic cancel_cleared;  // a report cleared the cancel pending of a live order
    logic [SessionW-1:0] session;
    logic [AccountW-1:0] account;
    logic [TokenW-1:0] token;
  } walker_write_t;

  // Cancel pending set by the walker, in the cycle it lands
  typedef struct packed {
    logic valid;
    logic [RecPtrW-1:0] ptr;
    logic [7:0] word;  // walker bits of the eight pointers sharing ptr[RecPtrW-1:3]
  } walker_set_t;

  // Header addresses formed in the port's staging and selected by the grant
  typedef struct packed {
    logic [1:0][InstBucketW-1:0] inst_bucket;  // way 0 and way 1
    logic [1:0][IdxBucketW-1:0] idx_bucket;  // sub-table 0 and 1
    logic cfg_enable;  // session configuration entry of the op's bank
    logic [AccountW-1:0] account;
    logic [PosSetW-1:0] pos_set;
  } op_pre_t;

  // PIPELINE BUNDLES
  // An op enters the core in the cycle after its grant (G+1 for an order, R+1 for a report).
  typedef enum logic [1:0] {
    OP_ORDER   = 2'd0,
    OP_REPORT  = 2'd1,
    OP_RELEASE = 2'd2   // internal release after a late abort
  } op_class_e;

  typedef struct packed {
    op_class_e op_class;
    logic [PortW-1:0] port;  // strategy port, or report port = session
    msg_kind_e kind;  // order kind; for a release the kind of the aborted message
    logic [7:0] rpt_type;  // report type byte (reports only)
    logic [7:0] rejected_type;  // exchange reject: rejected message type
    logic hold;  // verdict held one cycle, (G - H) odd
    logic bank;  // active bank at grant
    logic kill_global;  // sampled at grant
    logic kill_session;  // kill of this op's session, sampled at grant
    reason_e framing_reason;  // RSN_ACCEPT or a framing-group reason found at ingress
    order_hdr_t hdr;  // for reports: token, session and fill qty are mapped into hdr
    op_pre_t pre;  // orders only, as given by the grant in G
  } op_t;

  // Verdict, visible to egress, reject path and audit in cycle V
  typedef struct packed {
    logic [PortW-1:0] port;
    logic accept;
    reason_e reason;  // in monitor mode with accept: highest-priority waived reason
    msg_kind_e kind;
    logic fail_closed;  // one-beat audit record
    logic [7:0] session;  // as received
    logic [7:0] msg_type;  // as received
    logic [TokenW-1:0] token;
    logic [WordW-2:0] credit_used;  // account credit used after the verdict, 0 if no account
  } verdict_t;

  // Internal release request from egress after a late abort of an accepted message
  typedef struct packed {
    logic [PortW-1:0] port;
    logic [SessionW-1:0] session;
    msg_kind_e kind;
    logic [TokenW-1:0] token;
  } release_req_t;

  // Order table view of an order op, in G+8, with every older op's record update forwarded
  typedef struct packed {
    logic hit;  // (session, token) is live
    logic [RecPtrW-1:0] rec_ptr;
    order_record_t rec;
  } otab_view_t;

  // Core to order table, in G+10
  typedef struct packed {
    logic accept;
    msg_kind_e kind;
    logic [AccountW-1:0] account;  // new order: account from the session configuration
    logic [PosSetW-1:0] pos_set;  // new order: position set and way chosen by the serializer
    logic [PosWayW-1:0] pos_way;
    logic [WordW-2:0] notional_res;  // new: N of the order, replace: N of the new terms
  } otab_commit_t;

  // Record of a report or release, from the order table in R+8
  typedef struct packed {
    logic live;  // the record is open
    logic unexpected;  // the record state does not expect this report
    logic [AccountW-1:0] account;
    logic [PosSetW-1:0] pos_set;
    logic [PosWayW-1:0] pos_way;
    logic side;  // 0 buy (own word long), 1 sell (own word short)
  } rpt_effect_t;

  // Exposure change of the same report, also in R+8
  typedef struct packed {
    logic ends;  // the order closes (position live count drops)
    logic overfill;
    logic [QtyW-1:0] own_dec;  // subtracted from the own word
    logic [QtyW-1:0] other_dec;  // subtracted from the other word (fills)
    logic [WordW-2:0] credit_dec;  // subtracted from account credit used and the firm total
  } rpt_amount_t;

  // Indirect table access from the control port
  typedef enum logic [7:0] {
    TBL_NONE         = 8'd0,
    TBL_INSTRUMENT   = 8'd1,   // instrument slot, index = way * InstBuckets * 2 + bucket * 2 + slot
    TBL_REFPRICE     = 8'd2,   // reference price of an instrument slot
    TBL_SESSION_CFG  = 8'd3,   // shadow bank, index = port * 8 + session
    TBL_ACCOUNT_LIM  = 8'd4,   // shadow bank, index = account
    TBL_SESSION_RATE = 8'd5,   // shadow bank, index = session
    TBL_ACCOUNT_ST   = 8'd6,   // read only: credit used, rate state
    TBL_POSITION     = 8'd7,   // read only: tag, long, short, live; index = set * 4 + way
    TBL_RECORD       = 8'd8,   // read only: order record by pointer
    TBL_MOVE_INST    = 8'd9,   // write: move instrument slot (data word 0 = destination slot index)
    TBL_FIRM_LIM     = 8'd10,  // shadow bank, index 0: firm limit in data words 0 and 1
    TBL_FIRM_ST      = 8'd11,  // read only, index 0: firm used in data words 0 and 1
    TBL_MODE         = 8'd12,  // account mode, index = account (also mapped at RegMode)
    TBL_SESSION_ST   = 8'd13   // read only: session rate bucket, index = session
  } tbl_id_e;

  localparam int unsigned TblDataWords = 16;

  typedef struct packed {
    logic write;
    tbl_id_e table_id;
    logic [15:0] index;
    logic [TblDataWords*32-1:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic error;  // index out of range or table not writable
    logic [TblDataWords*32-1:0] rdata;
  } tbl_rsp_t;

  // REGISTER MAP (byte addresses)
  localparam logic [15:0] RegId = 16'h0000;  // RO 0x4C50_5752
  localparam logic [15:0] RegVersion = 16'h0004;  // RO
  localparam logic [15:0] RegCtrl = 16'h0008;  // [0] commit (self-clearing), [1] clear counters
  localparam logic [15:0] RegStatus = 16'h000C;  // RO
  localparam logic [15:0] RegKillGlobal = 16'h0010;  // [0]
  localparam logic [15:0] RegKillSession = 16'h0014;  // [7:0]
  localparam logic [15:0] RegAuditHigh = 16'h0018;  // fail-closed high-water mark, records
  localparam logic [15:0] RegStallLimit = 16'h001C;  // egress stall timeout, cycles
  localparam logic [15:0] RegLiveOrders = 16'h0020;  // RO
  localparam logic [15:0] RegFreePointers = 16'h0024;  // RO
  localparam logic [15:0] RegWalkerStatus = 16'h0028;  // RO [0] busy, [15:8] lane cursor busy
  localparam logic [15:0] RegWalkerPasses = 16'h002C;  // RO
  localparam logic [15:0] RegWalkerCancels = 16'h0030;  // RO
  localparam logic [15:0] RegTblSel = 16'h0040;  // table id
  localparam logic [15:0] RegTblIndex = 16'h0044;
  localparam logic [15:0] RegTblCmd = 16'h0048;  // write 1 read, 2 write; read [31] busy, [30] error
  localparam logic [15:0] RegTblData = 16'h0080;  // 16 words, 0x0080 to 0x00BC
  localparam logic [15:0] RegRejectCount = 16'h0100;  // 64 words: reason r at 0x0100 + 4r, r = 0 accepts
  localparam logic [15:0] RegEventCount = 16'h0200;  // 32 words of event counters, see event_e
  localparam logic [15:0] RegMode = 16'h1000;  // account a at 0x1000 + 4a, [1:0] mode

  // Event counters at RegEventCount + 4 * code
  typedef enum logic [4:0] {
    EVT_FILL           = 5'd0,
    EVT_CANCEL_ACK     = 5'd1,
    EVT_REPLACE_ACK    = 5'd2,
    EVT_EXCH_REJECT    = 5'd3,
    EVT_UNSOL_CANCEL   = 5'd4,
    EVT_UNKNOWN_TOKEN  = 5'd5,   // report for a token that is not live
    EVT_UNEXPECTED     = 5'd6,   // report its record state does not expect
    EVT_MALFORMED_RPT  = 5'd7,
    EVT_OVERFILL       = 5'd8,
    EVT_SATURATION     = 5'd9,
    EVT_LATE_ABORT     = 5'd10,
    EVT_RELEASE        = 5'd11,
    EVT_MALFORMED_FEED = 5'd12,
    EVT_FEED_UNKNOWN   = 5'd13,
    EVT_ORDER_END      = 5'd14,
    EVT_POSITION_FREE  = 5'd15,
    EVT_REPORT_HOLD    = 5'd16   // report arbiter cycles with a held report
  } event_e;

  localparam int unsigned NumEvents = 17;

  // RAM READ LATENCY
  // Cycles from a read request to its data at a wrapper built to the memory timing rule
  function automatic int unsigned ram_read_latency(input int unsigned macro_groups);
    return (macro_groups > 1) ? 4 : 3;
  endfunction

  // HASHES
  // CRC-32C, reflected, initial value and final XOR all ones, over whole bytes
  function automatic logic [31:0] crc32c_bytes(input logic [63:0] data, input int unsigned nbytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned b = 0; b < 8; b++) begin
      if (b < nbytes) begin
        crc = crc ^ {24'd0, data[8*b+:8]};
        for (int unsigned i = 0; i < 8; i++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] inst_hash(input logic [InstIdW-1:0] id);
    return crc32c_bytes({32'd0, id}, 4);
  endfunction

  function automatic logic [31:0] pos_hash(input logic [InstIdW-1:0] id,
                                           input logic [AccountW-1:0] account);
    return crc32c_bytes({16'd0, {(16 - AccountW) {1'b0}}, account, id}, 6);
  endfunction

  function automatic logic [31:0] token_hash(input logic [TokenW-1:0] token,
                                             input logic [SessionW-1:0] session);
    return crc32c_bytes({24'd0, {(8 - SessionW) {1'b0}}, session, token}, 5);
  endfunction

  // MESSAGE HELPERS
  // Late aborts a port can have waiting. Every grant lets one entry drain, and
  // a lane's next message but one is granted only after its current one has
  // left, unless its last header beat waits in the input register, which one
  // message of the port can do at a time.
  function automatic int unsigned late_depth(input int unsigned voq_depth);
    int unsigned by_lane;
    by_lane = 2 * NumSessions;
    if (voq_depth >= HeaderBeats) begin
      by_lane = NumSessions * ((voq_depth - HeaderBeats) / (HeaderBeats + 1) + 2);
      if ((voq_depth - HeaderBeats + 1) / (HeaderBeats + 1) > (voq_depth - HeaderBeats) / (HeaderBeats + 1)) begin
        by_lane = by_lane + 1;
      end
    end
    return by_lane;
  endfunction

  function automatic msg_kind_e kind_of(input logic [7:0] msg_type);
    case (msg_type)
      MSG_NEW: return KIND_NEW;
      MSG_REPLACE: return KIND_REPLACE;
      MSG_CANCEL: return KIND_CANCEL;
      default: return KIND_INVALID;
    endcase
  endfunction

  function automatic int unsigned beats_of(input msg_kind_e kind);
    case (kind)
      KIND_NEW: return NewBeats;
      KIND_REPLACE: return ReplaceBeats;
      default: return CancelBeats;
    endcase
  endfunction

  // TABLE HELPERS
  // Host writes store zero in reserved fields, so a read shows zero there
  function automatic inst_entry_t inst_host_entry(input inst_entry_t entry);
    inst_entry_t cleared;
    cleared = entry;
    cleared.reserved = '0;
    return cleared;
  endfunction

  function automatic account_limits_t limits_host_entry(input account_limits_t entry);
    account_limits_t cleared;
    cleared = entry;
    cleared.reserved = '0;
    cleared.reserved_high = '0;
    return cleared;
  endfunction

endpackage
