// AXI4-Lite register master. Requests are queued and served one at a time.
class lpw_axil_bfm;
  typedef enum int {
    REQ_READ,
    REQ_WRITE,
    REQ_POLL    // read until the busy mask clears
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] busy_mask;
    logic [31:0] error_mask;
    bit          slverr;      // SLVERR expected instead of OKAY
  } request_t;

  request_t queue[$];
  request_t current;
  int state;  // 0 idle, 1 address and data, 2 response, 3 read address, 4 read data
  int polls;
  logic [31:0] results[$];
  string failures[$];
  int bready_pct;

  bit awvalid;
  bit wvalid;
  bit bready;
  bit arvalid;
  bit rready;
  logic [15:0] addr;
  logic [31:0] wdata;

  function new();
    bready_pct = 100;
    flush();
  endfunction

  function void flush();
    queue.delete();
    results.delete();
    state = 0;
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    addr = '0;
    wdata = '0;
  endfunction

  function bit idle();
    return state == 0 && queue.size() == 0;
  endfunction

  function void write(logic [15:0] address, logic [31:0] value);
    request_t r;
    r.kind = REQ_WRITE;
    r.addr = address;
    r.data = value;
    queue.push_back(r);
  endfunction

  function void read(logic [15:0] address);
    request_t r;
    r.kind = REQ_READ;
    r.addr = address;
    queue.push_back(r);
  endfunction

  // An access that must be answered with SLVERR
  function void write_slverr(logic [15:0] address, logic [31:0] value);
    write(address, value);
    queue[$].slverr = 1;
  endfunction

  function void read_slverr(logic [15:0] address);
    read(address);
    queue[$].slverr = 1;
  endfunction

  function void poll(logic [15:0] address, logic [31:0] busy_mask, logic [31:0] error_mask);
    request_t r;
    r.kind = REQ_POLL;
    r.addr = address;
    r.busy_mask = busy_mask;
    r.error_mask = error_mask;
    queue.push_back(r);
  endfunction

  function void advance(bit aw_fire, bit b_fire, logic [1:0] bresp, bit ar_fire, bit r_fire,
                        logic [31:0] read_data, logic [1:0] rresp);
    case (state)
      1:
      if (aw_fire) begin
        awvalid = 0;
        wvalid  = 0;
        state   = 2;
      end
      2:
      if (b_fire) begin
        if (bresp != (current.slverr ? 2'd2 : 2'd0))
          failures.push_back($sformatf("write %h: response %0d", current.addr, bresp));
        state = 0;
      end
      3:
      if (ar_fire) begin
        arvalid = 0;
        state   = 4;
      end
      4:
      if (r_fire) begin
        if (rresp != (current.slverr ? 2'd2 : 2'd0))
          failures.push_back($sformatf("read %h: response %0d", current.addr, rresp));
        state = 0;
        if (current.kind == REQ_READ) begin
          results.push_back(read_data);
        end else if ((read_data & current.busy_mask) != 0 && polls < 2000) begin
          polls++;
          arvalid = 1;
          state   = 3;
        end else if ((read_data & (current.busy_mask | current.error_mask)) != 0) begin
          failures.push_back($sformatf(
                             "poll %h: status %h after %0d reads", current.addr, read_data, polls));
        end
      end
      default: ;
    endcase
    if (state == 0 && queue.size() != 0) begin
      current = queue.pop_front();
      addr = current.addr;
      wdata = current.data;
      polls = 0;
      if (current.kind == REQ_WRITE) begin
        awvalid = 1;
        wvalid  = 1;
        state   = 1;
      end else begin
        arvalid = 1;
        state   = 3;
      end
    end
    bready = $urandom_range(99) < bready_pct;
    rready = $urandom_range(99) < bready_pct;
  endfunction
endclass
