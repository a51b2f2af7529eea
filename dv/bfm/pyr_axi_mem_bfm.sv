module pyr_axi_mem_bfm #(
    parameter int unsigned AddrW = 64,
    parameter int unsigned DataW = 128,
    parameter int unsigned IdW = 4,
    parameter int unsigned MaxLen = 15,  // largest awlen the master may use
    parameter int unsigned Depth = 8  // addresses accepted ahead of their data
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [      IdW-1:0] awid,
    input  logic [    AddrW-1:0] awaddr,
    input  logic [          7:0] awlen,
    input  logic [          2:0] awsize,
    input  logic [          1:0] awburst,
    input  logic                 awvalid,
    output logic                 awready,
    input  logic [    DataW-1:0] wdata,
    input  logic [(DataW/8)-1:0] wstrb,
    input  logic                 wlast,
    input  logic                 wvalid,
    output logic                 wready,
    output logic [      IdW-1:0] bid,
    output logic [          1:0] bresp,
    output logic                 bvalid,
    input  logic                 bready
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBytes = 4096;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [DataW-1:0] beat_t;
  typedef logic [AddrW-1:0] addr_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    logic [IdW-1:0] id;
    logic [1:0] resp;
  } request_t;

  typedef struct {
    beat_t data[$];
    logic [BeatBytes-1:0] strb[$];
  } burst_t;

  typedef struct {
    logic [IdW-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } response_t;

  // An armed error answers the next write whose address lies in [low, high) and
  // whose bits under mask equal (or, with equal clear, differ from) match.
  typedef struct {
    addr_t low;
    addr_t high;
    addr_t mask;
    addr_t match;
    bit equal;
    logic [1:0] resp;
  } error_rule_t;

  // SETTINGS
  int unsigned ready_low_percent = 0;  // awready and wready held low at random
  int unsigned response_delay_max = 0;  // bvalid 0 to this many cycles after the last beat
  bit quiet_checks = 1'b0;

  // STATUS
  beat_t memory[longint unsigned];  // by beat index, address / BeatBytes
  longint unsigned cycle = 0;
  int unsigned bursts_done = 0;
  int unsigned beats_done = 0;
  int unsigned errors_sent = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  request_t requests[$];
  burst_t bursts[$];
  burst_t partial;
  response_t responses[$];
  error_rule_t rules[$];

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
  end

  function automatic void fault(input string text);
    errors++;
    if (!quiet_checks) $error("AXI memory: %s", text);
  endfunction

  // MEMORY ACCESS
  function automatic beat_t read_beat(input addr_t addr);
    longint unsigned index;
    index = longint'(addr >> BeatShift);
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic logic [7:0] read_byte(input addr_t addr);
    beat_t beat;
    beat = read_beat(addr);
    return beat[8*(addr%BeatBytes)+:8];
  endfunction

  function automatic longint unsigned read_field(input addr_t addr, input int size);
    longint unsigned value;
    value = 0;
    for (int k = size - 1; k >= 0; k--)
    value = (value << 8) | longint'(read_byte(addr + addr_t'(k)));
    return value;
  endfunction

  function automatic void write_byte(input addr_t addr, input logic [7:0] value);
    longint unsigned index;
    beat_t beat;
    index = longint'(addr >> BeatShift);
    beat = memory.exists(index) ? memory[index] : '0;
    beat[8*(addr%BeatBytes)+:8] = value;
    memory[index] = beat;
  endfunction

  function automatic void fill(input addr_t addr, input int unsigned bytes,
                               input logic [7:0] value);
    for (int unsigned k = 0; k < bytes; k++) write_byte(addr + addr_t'(k), value);
  endfunction

  // ERROR INJECTION
  function automatic void arm_error(input addr_t low, input addr_t high, input addr_t mask,
                                    input addr_t match, input bit equal, input logic [1:0] resp);
    error_rule_t rule;
    rule.low   = low;
    rule.high  = high;
    rule.mask  = mask;
    rule.match = match;
    rule.equal = equal;
    rule.resp  = resp;
    rules.push_back(rule);
  endfunction

  function automatic logic [1:0] pick_response(input addr_t addr);
    foreach (rules[k]) begin
      if (addr >= rules[k].low && addr < rules[k].high &&
          (((addr & rules[k].mask) == rules[k].match) == rules[k].equal)) begin
        logic [1:0] resp;
        resp = rules[k].resp;
        rules.delete(k);
        return resp;
      end
    end
    return RespOkay;
  endfunction

  function automatic bit pick_ready();
    if (ready_low_percent == 0) return 1'b1;
    return $urandom_range(99, 0) >= ready_low_percent;
  endfunction

  // ADDRESS CHECKS
  function automatic void check_request(input addr_t addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    checks++;
    if (burst != BurstIncr) fault($sformatf("awburst %0d at 0x%0h, not INCR", burst, addr));
    if (size != 3'(BeatShift)) fault($sformatf("awsize %0d at 0x%0h", size, addr));
    if (len > MaxLen) fault($sformatf("awlen %0d at 0x%0h, above %0d", len, addr, MaxLen));
    if (addr % BeatBytes != 0) fault($sformatf("address 0x%0h not aligned to a beat", addr));
    first = longint'(addr);
    last  = first + longint'((int'(len) + 1) * BeatBytes) - 1;
    if (first / PageBytes != last / PageBytes) begin
      fault($sformatf("burst 0x%0h to 0x%0h crosses a 4 KB boundary", first, last));
    end
  endfunction

  // Data is stored only for an OKAY response, so an errored write leaves memory as it was.
  task automatic complete(input request_t request, input burst_t burst);
    response_t response;
    longint unsigned index;
    beat_t beat;
    checks++;
    if (burst.data.size() != request.beats) begin
      fault($sformatf(
            "write to 0x%0h has %0d beats for awlen %0d (wlast misplaced)",
            request.addr,
            burst.data.size(),
            request.beats - 1
            ));
    end
    if (request.resp == RespOkay) begin
      foreach (burst.data[b]) begin
        index = longint'(request.addr >> BeatShift) + longint'(b);
        beat  = memory.exists(index) ? memory[index] : '0;
        for (int k = 0; k < BeatBytes; k++) begin
          if (burst.strb[b][k]) beat[8*k+:8] = burst.data[b][8*k+:8];
        end
        memory[index] = beat;
      end
    end else begin
      errors_sent++;
    end
    bursts_done++;
    beats_done += burst.data.size();
    response.id   = request.id;
    response.resp = request.resp;
    response.due  = cycle + longint'($urandom_range(response_delay_max, 0));
    if (responses.size() != 0 && responses[$].due > response.due) response.due = responses[$].due;
    responses.push_back(response);
  endtask

  // SLAVE
  logic                 aw_waiting;  // awvalid without awready at the last edge
  logic                 w_waiting;
  logic [    AddrW-1:0] aw_held_addr;
  logic [          7:0] aw_held_len;
  logic [    DataW-1:0] w_held_data;
  logic [BeatBytes-1:0] w_held_strb;
  logic                 w_held_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      aw_waiting <= 1'b0;
      w_waiting <= 1'b0;
      requests.delete();
      bursts.delete();
      responses.delete();
      partial.data.delete();
      partial.strb.delete();
    end else begin
      bit b_open;
      cycle <= cycle + 1;

      // HANDSHAKE RULES
      if ($isunknown({awvalid, wvalid, bready})) fault("awvalid, wvalid or bready unknown");
      if (aw_waiting && !(awvalid && awaddr == aw_held_addr && awlen == aw_held_len)) begin
        fault("awvalid dropped or address changed before awready");
      end
      if (w_waiting && !(wvalid && wdata == w_held_data && wstrb == w_held_strb &&
                          wlast == w_held_last)) begin
        fault("wvalid dropped or data changed before wready");
      end
      aw_waiting   <= awvalid && !awready;
      w_waiting    <= wvalid && !wready;
      aw_held_addr <= awaddr;
      aw_held_len  <= awlen;
      w_held_data  <= wdata;
      w_held_strb  <= wstrb;
      w_held_last  <= wlast;

      // ADDRESS
      if (awvalid && awready) begin
        request_t request;
        if ($isunknown({awaddr, awlen, awsize, awburst, awid})) fault("AW payload unknown");
        check_request(awaddr, awlen, awsize, awburst);
        request.addr = awaddr;
        request.beats = int'(awlen) + 1;
        request.id = awid;
        request.resp = pick_response(awaddr);
        requests.push_back(request);
      end

      // DATA
      if (wvalid && wready) begin
        if ($isunknown({wdata, wstrb, wlast})) fault("W payload unknown");
        partial.data.push_back(wdata);
        partial.strb.push_back(wstrb);
        if (wlast || partial.data.size() > MaxLen + 1) begin
          bursts.push_back(partial);
          partial.data.delete();
          partial.strb.delete();
        end
      end

      while (requests.size() != 0 && bursts.size() != 0) begin
        complete(requests.pop_front(), bursts.pop_front());
      end

      // RESPONSE
      b_open = !bvalid || bready;
      if (bvalid && bready) void'(responses.pop_front());
      if (b_open) begin
        if (responses.size() != 0 && responses[0].due <= cycle) begin
          bvalid <= 1'b1;
          bid    <= responses[0].id;
          bresp  <= responses[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // READY
      awready <= (requests.size() < Depth) && pick_ready();
      wready  <= (bursts.size() < Depth) && pick_ready();
    end
  end

endmodule
