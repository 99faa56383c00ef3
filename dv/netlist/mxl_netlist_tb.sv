`timescale 1ns / 1ps

module mxl_netlist_tb;

  localparam int ClockPeriod = 10;
  localparam int WatchdogCycles = 12000;
  localparam int InitBound = 140;  // rst_ni rising to the subordinate readies, layout build
  localparam int ApbResetBound = 6;  // rst_ni rising to pready of an access started in reset
  localparam int ResetEndBound = 4;  // rst_ni rising to the end of the internal reset
  localparam int MemLatency = 24;
  localparam int WindowLines = 8192;  // lines from address 0 that the test may write, 13 index bits
  localparam int MaxBursts = 256;
  localparam int MaxBeats = 1024;
  localparam int IdFifoDepth = 64;
  localparam int MemQueueDepth = 64;
  localparam int MemIdWidth = 5;

  localparam logic [31:0] IdValue = 32'h4D58_4C43;
  localparam logic [31:0] CfgPortsValue = 32'h1002_0101;
  localparam logic [31:0] CfgSliceValue = 32'h4010_0040;

  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;
  localparam logic [3:0] CacheAlloc = 4'b1111;
  localparam logic [3:0] CacheNoAlloc = 4'b0011;

  // PORT LAYOUT
  // Field order and widths of the interface specification, layout build
  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [3:0]  region;
    logic [3:0]  user;
  } s_ax_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [39:0]           addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [3:0]            region;
    logic [3:0]            user;
  } m_ax_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } w_t;

  typedef struct packed {
    s_ax_t aw;
    logic  aw_valid;
    w_t    w;
    logic  w_valid;
    logic  b_ready;
    s_ax_t ar;
    logic  ar_valid;
    logic  r_ready;
  } s_req_t;

  typedef struct packed {
    logic         aw_ready;
    logic         ar_ready;
    logic         w_ready;
    logic         b_valid;
    logic [3:0]   b_id;
    logic [1:0]   b_resp;
    logic         r_valid;
    logic [3:0]   r_id;
    logic [255:0] r_data;
    logic [1:0]   r_resp;
    logic         r_last;
  } s_rsp_t;

  typedef struct packed {
    m_ax_t aw;
    logic  aw_valid;
    w_t    w;
    logic  w_valid;
    logic  b_ready;
    m_ax_t ar;
    logic  ar_valid;
    logic  r_ready;
  } m_req_t;

  typedef struct packed {
    logic                  aw_ready;
    logic                  ar_ready;
    logic                  w_ready;
    logic                  b_valid;
    logic [MemIdWidth-1:0] b_id;
    logic [1:0]            b_resp;
    logic                  r_valid;
    logic [MemIdWidth-1:0] r_id;
    logic [255:0]          r_data;
    logic [1:0]            r_resp;
    logic                  r_last;
  } m_rsp_t;

  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  s_req_t s_req;
  s_rsp_t s_rsp;
  m_req_t m_req;
  m_rsp_t m_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  logic [3:0] pwr_down;

  always #(ClockPeriod / 2) clk = ~clk;

  mxl_netlist_dut u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .s_axi_req_i(s_req),
      .s_axi_rsp_o(s_rsp),
      .m_axi_req_o(m_req),
      .m_axi_rsp_i(m_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq),
      .pwr_down_o (pwr_down)
  );

  // Every input changes one time unit after the rising edge, and every output
  // is sampled at the falling edge, so a handshake seen at the falling edge
  // takes place at the next rising edge in both simulators.
  s_req_t s_req_next;
  m_rsp_t m_rsp_next;

  always @(posedge clk) begin
    #1;
    s_req = s_req_next;
    m_rsp = m_rsp_next;
  end

  // RESULTS
  int cycle = 0;
  int errors = 0;
  int beats_checked = 0;
  int bytes_checked = 0;
  int b_checked = 0;
  int known_cycles = 0;
  int mem_reads = 0;
  int mem_writes = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $display("FAIL mxl_netlist_tb: too many errors");
      $fatal(1);
    end
  endtask

  // MEMORY CONTENTS
  // Memory starts with a pattern of the address, so reads of lines that were
  // never written are checked as well.
  logic [511:0] expect_line[WindowLines];  // the cache as transparent memory
  logic [511:0] mem_line[WindowLines];  // the memory model behind the block

  function automatic logic [511:0] initial_line(input logic [33:0] line);
    logic [511:0] value;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = {line[17:0], 14'(word)} ^ 32'hC3A5_0000;
    end
    return value;
  endfunction

  function automatic logic [511:0] read_memory(input logic [33:0] line);
    if (line < 34'(WindowLines)) return mem_line[line[12:0]];
    return initial_line(line);
  endfunction

  initial begin
    for (int line = 0; line < WindowLines; line++) begin
      expect_line[line] = initial_line(34'(line));
      mem_line[line[12:0]] = initial_line(34'(line));
    end
  end

  // AXI ADDRESSING
  function automatic logic [39:0] beat_address(input s_ax_t ax, input int beat);
    logic [39:0] bytes;
    logic [39:0] aligned;
    logic [39:0] wrap_bytes;
    logic [39:0] lower;
    bytes   = 40'd1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    if (ax.burst == BurstFixed) return ax.addr;
    if (ax.burst == BurstWrap) begin
      wrap_bytes = bytes * (40'(ax.len) + 1);
      lower = ax.addr & ~(wrap_bytes - 1);
      return lower + ((aligned - lower + 40'(beat) * bytes) & (wrap_bytes - 1));
    end
    return (beat == 0) ? ax.addr : aligned + 40'(beat) * bytes;
  endfunction

  // Byte lanes a beat addresses
  function automatic logic [31:0] beat_lanes(input s_ax_t ax, input int beat);
    logic [39:0] addr;
    logic [39:0] bytes;
    logic [31:0] lanes;
    addr  = beat_address(ax, beat);
    bytes = 40'd1 << ax.size;
    lanes = '0;
    for (int lane = 0; lane < 32; lane++) begin
      if (40'(lane) >= (addr & 40'h1F) && 40'(lane) < ((addr & 40'h1F & ~(bytes - 1)) + bytes)) begin
        lanes[lane] = 1'b1;
      end
    end
    return lanes;
  endfunction

  // AGENT TABLES
  // Bursts are issued in table order on AW and AR, and W follows AW order.
  s_ax_t aw_table[MaxBursts];
  int aw_count = 0;
  int aw_sent = 0;
  int b_count = 0;

  w_t w_table[MaxBeats];
  int w_count = 0;
  int w_sent = 0;

  s_ax_t ar_table[MaxBursts];
  int ar_count = 0;
  int ar_sent = 0;
  int r_done = 0;

  int b_fifo[16][IdFifoDepth];
  int b_head[16];
  int b_tail[16];
  int r_fifo[16][IdFifoDepth];
  int r_head[16];
  int r_tail[16];
  int r_beat[16];

  int data_seed = 1;

  initial begin
    for (int id = 0; id < 16; id++) begin
      b_head[id] = 0;
      b_tail[id] = 0;
      r_head[id] = 0;
      r_tail[id] = 0;
      r_beat[id] = 0;
    end
  end

  // Queues one write burst and applies it to the expected contents. The test
  // never has a read outstanding on a line that a queued write touches.
  task automatic write_burst(input logic [3:0] id, input logic [39:0] addr, input int len,
                             input logic [2:0] size, input logic [1:0] burst,
                             input logic [3:0] cache, input logic [31:0] strobe_mask);
    s_ax_t ax;
    w_t beat_data;
    logic [255:0] data;
    logic [31:0] strobes;
    logic [39:0] beat_addr;
    logic [33:0] line;
    logic [5:0] offset;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = size;
    ax.burst = burst;
    ax.cache = cache;
    aw_table[aw_count] = ax;
    b_fifo[id][b_tail[id]%IdFifoDepth] = aw_count;
    b_tail[id]++;
    aw_count++;
    for (int beat = 0; beat <= len; beat++) begin
      beat_addr = beat_address(ax, beat);
      strobes   = beat_lanes(ax, beat) & strobe_mask;
      for (int word = 0; word < 8; word++) begin
        data[word*32+:32] = 32'(data_seed) * 32'h9E37_79B1 + 32'(word) * 32'h85EB_CA77;
      end
      data_seed++;
      line = beat_addr[39:6];
      if (line >= 34'(WindowLines)) fail("test writes outside its window");
      for (int lane = 0; lane < 32; lane++) begin
        if (strobes[lane]) begin
          offset = {beat_addr[5], 5'(lane)};
          expect_line[line[12:0]][offset*8+:8] = data[lane*8+:8];
        end
      end
      beat_data.data   = data;
      beat_data.strb   = strobes;
      beat_data.last   = (beat == len);
      w_table[w_count] = beat_data;
      w_count++;
    end
  endtask

  task automatic read_burst(input logic [3:0] id, input logic [39:0] addr, input int len,
                            input logic [2:0] size, input logic [1:0] burst,
                            input logic [3:0] cache);
    s_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = size;
    ax.burst = burst;
    ax.cache = cache;
    ar_table[ar_count] = ax;
    r_fifo[id][r_tail[id]%IdFifoDepth] = ar_count;
    r_tail[id]++;
    ar_count++;
  endtask

  // SUBORDINATE SIDE
  logic agent_open = 1'b0;  // the agent leaves reset with the block
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  int burst;
  logic [39:0] beat_addr;
  logic [33:0] line;
  logic [31:0] lanes;
  logic [255:0] r_data;
  s_ax_t read_ax;

  always @(negedge clk) begin
    r_data  = s_rsp.r_data;
    aw_fire = s_req.aw_valid && s_rsp.aw_ready === 1'b1;
    w_fire  = s_req.w_valid && s_rsp.w_ready === 1'b1;
    ar_fire = s_req.ar_valid && s_rsp.ar_ready === 1'b1;
    b_fire  = s_req.b_ready && s_rsp.b_valid === 1'b1;
    r_fire  = s_req.r_ready && s_rsp.r_valid === 1'b1;

    if (aw_fire) aw_sent++;
    if (w_fire) w_sent++;
    if (ar_fire) ar_sent++;

    // Write responses in AW order per ID
    if (b_fire) begin
      if (b_head[s_rsp.b_id] == b_tail[s_rsp.b_id] || b_fifo[s_rsp.b_id][b_head[s_rsp.b_id]%IdFifoDepth] >= aw_sent) begin
        fail($sformatf("B with ID %0d and no write of that ID outstanding", s_rsp.b_id));
      end else begin
        if (s_rsp.b_resp !== 2'b00)
          fail($sformatf("B resp %b for ID %0d", s_rsp.b_resp, s_rsp.b_id));
        b_head[s_rsp.b_id]++;
        b_count++;
        b_checked++;
      end
    end

    // Read data against the expected contents, in AR order per ID
    if (r_fire) begin
      if (r_head[s_rsp.r_id] == r_tail[s_rsp.r_id] || r_fifo[s_rsp.r_id][r_head[s_rsp.r_id]%IdFifoDepth] >= ar_sent) begin
        fail($sformatf("R with ID %0d and no read of that ID outstanding", s_rsp.r_id));
      end else begin
        burst = r_fifo[s_rsp.r_id][r_head[s_rsp.r_id]%IdFifoDepth];
        read_ax = ar_table[burst];
        beat_addr = beat_address(read_ax, r_beat[s_rsp.r_id]);
        lanes = beat_lanes(read_ax, r_beat[s_rsp.r_id]);
        line = beat_addr[39:6];
        if (s_rsp.r_resp !== 2'b00) fail($sformatf("R resp %b at %h", s_rsp.r_resp, beat_addr));
        if (s_rsp.r_last !== (r_beat[s_rsp.r_id] == int'(read_ax.len))) begin
          fail($sformatf(
               "R last %b on beat %0d of the read at %h",
               s_rsp.r_last,
               r_beat[s_rsp.r_id],
               read_ax.addr
               ));
        end
        for (int lane = 0; lane < 32; lane++) begin
          if (lanes[lane]) begin
            bytes_checked++;
            if (r_data[lane*8+:8] !== expect_line[line[12:0]][{beat_addr[5], 5'(lane)}*8+:8]) begin
              fail($sformatf(
                   "R data at %h lane %0d: %h, expected %h",
                   beat_addr,
                   lane,
                   r_data[lane*8+:8],
                   expect_line[line[12:0]][{beat_addr[5], 5'(lane)}*8+:8]
                   ));
              break;
            end
          end
        end
        beats_checked++;
        if (r_beat[s_rsp.r_id] == int'(read_ax.len)) begin
          r_beat[s_rsp.r_id] = 0;
          r_head[s_rsp.r_id]++;
          r_done++;
        end else begin
          r_beat[s_rsp.r_id]++;
        end
      end
    end

    // Next drive, with a little backpressure on B and R
    s_req_next = '0;
    if (agent_open) begin
      if (aw_sent < aw_count) begin
        s_req_next.aw = aw_table[aw_sent];
        s_req_next.aw_valid = 1'b1;
      end
      if (w_sent < w_count) begin
        s_req_next.w = w_table[w_sent];
        s_req_next.w_valid = 1'b1;
      end
      if (ar_sent < ar_count) begin
        s_req_next.ar = ar_table[ar_sent];
        s_req_next.ar_valid = 1'b1;
      end
      s_req_next.b_ready = (cycle % 5) != 2;
      s_req_next.r_ready = (cycle % 7) != 4;
    end
  end

  // MEMORY MODEL
  // One memory controller: reads answer in order after a fixed latency with
  // the data of the moment the AR was taken, and a write is applied once its
  // AW and both W beats have arrived.
  logic mem_open = 1'b0;
  m_ax_t mem_ar_q[MemQueueDepth];
  logic [511:0] mem_ar_data[MemQueueDepth];
  int mem_ar_due[MemQueueDepth];
  int mem_ar_head = 0;
  int mem_ar_tail = 0;
  logic mem_r_beat = 1'b0;

  m_ax_t mem_aw_q[MemQueueDepth];
  int mem_aw_head = 0;
  int mem_aw_tail = 0;
  w_t mem_w_q[MemQueueDepth];
  int mem_w_head = 0;
  int mem_w_tail = 0;
  logic [MemIdWidth-1:0] mem_b_id[MemQueueDepth];
  logic [33:0] mem_b_line[MemQueueDepth];
  int mem_b_due[MemQueueDepth];
  int mem_b_head = 0;
  int mem_b_tail = 0;

  // Lines and IDs with a memory transaction outstanding
  logic [33:0] busy_line[32];
  logic [MemIdWidth-1:0] busy_id[32];
  logic busy_valid[32];

  initial begin
    for (int entry = 0; entry < 32; entry++) busy_valid[entry] = 1'b0;
  end

  task automatic claim(input logic [33:0] claim_line, input logic [MemIdWidth-1:0] claim_id);
    int free_entry;
    free_entry = -1;
    for (int entry = 0; entry < 32; entry++) begin
      if (busy_valid[entry] && busy_line[entry] == claim_line) begin
        fail($sformatf("second memory transaction on line %h", claim_line));
      end
      if (busy_valid[entry] && busy_id[entry] == claim_id) begin
        fail($sformatf("memory ID %h reused while outstanding", claim_id));
      end
      if (!busy_valid[entry] && free_entry < 0) free_entry = entry;
    end
    if (free_entry < 0) begin
      fail("more than 32 memory transactions outstanding");
    end else begin
      busy_valid[free_entry] = 1'b1;
      busy_line[free_entry] = claim_line;
      busy_id[free_entry] = claim_id;
    end
  endtask

  task automatic free_line(input logic [33:0] release_line);
    for (int entry = 0; entry < 32; entry++) begin
      if (busy_valid[entry] && busy_line[entry] == release_line) busy_valid[entry] = 1'b0;
    end
  endtask

  function automatic logic bad_command(input m_ax_t ax, input logic [1:0] burst_kind);
    return ^ax === 1'bx || ax.len != 8'd1 || ax.size != 3'd5 || ax.burst != burst_kind ||
        ax.lock || ax.cache != 4'b0010 || ax.prot != 0 || ax.qos != 0 || ax.region != 0 ||
        ax.user != 0 || ax.addr[4:0] != 0;
  endfunction

  logic mem_ar_fire;
  logic mem_aw_fire;
  logic mem_w_fire;
  logic mem_r_fire;
  logic mem_b_fire;
  logic [33:0] mem_line_addr;
  logic [511:0] mem_value;
  logic [255:0] mem_data[2];
  logic [31:0] mem_strb[2];
  logic [1:0] mem_last;
  logic mem_half;
  m_ax_t mem_ax;
  w_t mem_w;

  always @(negedge clk) begin
    mem_ar_fire = m_req.ar_valid === 1'b1 && m_rsp.ar_ready;
    mem_aw_fire = m_req.aw_valid === 1'b1 && m_rsp.aw_ready;
    mem_w_fire  = m_req.w_valid === 1'b1 && m_rsp.w_ready;
    mem_r_fire  = m_rsp.r_valid && m_req.r_ready === 1'b1;
    mem_b_fire  = m_rsp.b_valid && m_req.b_ready === 1'b1;

    if (mem_ar_fire) begin
      if (bad_command(m_req.ar, BurstWrap))
        fail($sformatf("memory AR %h breaks the line rules", m_req.ar));
      mem_line_addr = m_req.ar.addr[39:6];
      claim(mem_line_addr, m_req.ar.id);
      mem_ar_q[mem_ar_tail%MemQueueDepth] = m_req.ar;
      mem_ar_data[mem_ar_tail%MemQueueDepth] = read_memory(mem_line_addr);
      mem_ar_due[mem_ar_tail%MemQueueDepth] = cycle + MemLatency;
      mem_ar_tail++;
      mem_reads++;
    end

    if (mem_aw_fire) begin
      if (bad_command(m_req.aw, BurstIncr) || m_req.aw.addr[5]) begin
        fail($sformatf("memory AW %h breaks the line rules", m_req.aw));
      end
      claim(m_req.aw.addr[39:6], m_req.aw.id);
      mem_aw_q[mem_aw_tail%MemQueueDepth] = m_req.aw;
      mem_aw_tail++;
    end

    if (mem_w_fire) begin
      if (^{m_req.w.strb, m_req.w.last} === 1'bx) fail("memory W with unknown strobes or last");
      mem_w_q[mem_w_tail%MemQueueDepth] = m_req.w;
      mem_w_tail++;
    end

    if (mem_r_fire) begin
      if (mem_r_beat) begin
        mem_ax = mem_ar_q[mem_ar_head%MemQueueDepth];
        free_line(mem_ax.addr[39:6]);
        mem_ar_head++;
        mem_r_beat = 1'b0;
      end else begin
        mem_r_beat = 1'b1;
      end
    end

    if (mem_b_fire) begin
      free_line(mem_b_line[mem_b_head%MemQueueDepth]);
      mem_b_head++;
    end

    // Apply a complete write
    if (mem_aw_head < mem_aw_tail && mem_w_tail - mem_w_head >= 2) begin
      mem_ax = mem_aw_q[mem_aw_head%MemQueueDepth];
      mem_line_addr = mem_ax.addr[39:6];
      for (int half = 0; half < 2; half++) begin
        mem_w = mem_w_q[(mem_w_head+half)%MemQueueDepth];
        mem_data[half] = mem_w.data;
        mem_strb[half] = mem_w.strb;
        mem_last[half] = mem_w.last;
      end
      if (mem_last !== 2'b10) fail("memory write without two beats");
      if (mem_line_addr >= 34'(WindowLines)) begin
        fail($sformatf("memory write to line %h, which the test never wrote", mem_line_addr));
      end else begin
        mem_value = mem_line[mem_line_addr[12:0]];
        for (int half = 0; half < 2; half++) begin
          for (int lane = 0; lane < 32; lane++) begin
            if (mem_strb[half][lane]) begin
              if (^mem_data[half][lane*8+:8] === 1'bx) fail("memory write of unknown data");
              mem_value[(half*32+lane)*8+:8] = mem_data[half][lane*8+:8];
            end
          end
        end
        mem_line[mem_line_addr[12:0]] = mem_value;
      end
      mem_b_id[mem_b_tail%MemQueueDepth]   = mem_ax.id;
      mem_b_line[mem_b_tail%MemQueueDepth] = mem_line_addr;
      mem_b_due[mem_b_tail%MemQueueDepth]  = cycle + MemLatency / 2;
      mem_b_tail++;
      mem_aw_head++;
      mem_w_head += 2;
      mem_writes++;
    end

    m_rsp_next = '0;
    if (mem_open) begin
      m_rsp_next.ar_ready = (cycle % 6) != 1;
      m_rsp_next.aw_ready = (cycle % 4) != 3;
      m_rsp_next.w_ready  = (cycle % 5) != 0;
      if (mem_ar_head < mem_ar_tail && cycle >= mem_ar_due[mem_ar_head%MemQueueDepth]) begin
        m_rsp_next.r_valid = 1'b1;
        mem_ax = mem_ar_q[mem_ar_head%MemQueueDepth];
        m_rsp_next.r_id = mem_ax.id;
        mem_half = mem_ax.addr[5] ^ mem_r_beat;
        mem_value = mem_ar_data[mem_ar_head%MemQueueDepth];
        m_rsp_next.r_data = mem_half ? mem_value[511:256] : mem_value[255:0];
        m_rsp_next.r_resp = 2'b00;
        m_rsp_next.r_last = mem_r_beat;
      end
      if (mem_b_head < mem_b_tail && cycle >= mem_b_due[mem_b_head%MemQueueDepth]) begin
        m_rsp_next.b_valid = 1'b1;
        m_rsp_next.b_id = mem_b_id[mem_b_head%MemQueueDepth];
        m_rsp_next.b_resp = 2'b00;
      end
    end
  end

  // CONTROL OUTPUTS
  // Every valid and ready, pready, irq_o and pwr_down_o must be known from
  // the first falling edge in reset on, and hold the values of the
  // specification while in reset.
  logic reset_seen = 1'b0;
  int release_cycle = -1;  // cycle in which rst_ni rose
  int aw_ready_cycle = -1;
  int ar_ready_cycle = -1;
  logic [15:0] control;

  always @(negedge clk) begin
    cycle++;
    control = {
      s_rsp.aw_ready,
      s_rsp.ar_ready,
      s_rsp.w_ready,
      s_rsp.b_valid,
      s_rsp.r_valid,
      m_req.aw_valid,
      m_req.w_valid,
      m_req.b_ready,
      m_req.ar_valid,
      m_req.r_ready,
      apb_rsp.pready,
      irq,
      pwr_down
    };
    if (rst_ni === 1'b0) reset_seen = 1'b1;
    if (reset_seen) begin
      known_cycles++;
      if (^control === 1'bx) begin
        fail($sformatf(
             "unknown control output, {s aw_ready ar_ready w_ready b_valid r_valid, %s%b",
             "m aw_valid w_valid b_ready ar_valid r_ready, pready, irq, pwr_down} = ",
             control
             ));
      end
      if (rst_ni === 1'b0 && control !== '0)
        fail($sformatf("control outputs %b in reset", control));
      if (irq !== 1'b0) fail("irq_o asserted with no cause enabled");
      if (pwr_down !== '0) fail("pwr_down_o asserted with no way disabled");
      if (release_cycle >= 0 && cycle > release_cycle + ResetEndBound) begin
        if (m_req.r_ready !== 1'b1 || m_req.b_ready !== 1'b1)
          fail("memory r_ready or b_ready low out of reset");
      end
      if (release_cycle >= 0 && aw_ready_cycle < 0 && s_rsp.aw_ready === 1'b1)
        aw_ready_cycle = cycle;
      if (release_cycle >= 0 && ar_ready_cycle < 0 && s_rsp.ar_ready === 1'b1)
        ar_ready_cycle = cycle;
    end
    if (cycle > WatchdogCycles) begin
      $display(
          "FAIL mxl_netlist_tb: watchdog after %0d cycles (AW %0d/%0d, B %0d, AR %0d/%0d, R %0d)",
          cycle, aw_sent, aw_count, b_count, ar_sent, ar_count, r_done);
      $fatal(1);
    end
  end

  // APB
  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output int waited);
    apb_req = '0;
    apb_req.paddr = addr;
    apb_req.psel = 1'b1;
    next_cycle();
    apb_req.penable = 1'b1;
    waited = 0;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready === 1'b1) break;
      waited++;
      if (waited > 1000) begin
        fail($sformatf("APB read of %h never completes", addr));
        break;
      end
    end
    data = apb_rsp.prdata;
    if (apb_rsp.pslverr !== 1'b0) fail($sformatf("APB read of %h with pslverr", addr));
    next_cycle();
    apb_req = '0;
  endtask

  // WAITS
  task automatic wait_writes();
    while (b_count < aw_count) next_cycle();
  endtask

  task automatic wait_reads();
    while (r_done < ar_count) next_cycle();
  endtask

  // TEST
  logic [31:0] apb_data;
  int apb_waited;
  int apb_done_cycle;
  logic [39:0] set_base;

  initial begin
    apb_req = '0;
    s_req_next = '0;
    m_rsp_next = '0;
    s_req = '0;
    m_rsp = '0;

    // Reset from the unknown state before the first clock edge, with an ID
    // read started in reset
    #1;
    rst_ni = 1'b0;
    repeat (4) next_cycle();
    fork
      begin
        apb_read(12'h000, apb_data, apb_waited);
        apb_done_cycle = cycle;
      end
      begin
        repeat (4) next_cycle();
        @(posedge clk);
        #1;
        rst_ni = 1'b1;
        release_cycle = cycle;
        agent_open = 1'b1;
        mem_open = 1'b1;
      end
    join
    if (apb_data !== IdValue) fail($sformatf("ID reads %h", apb_data));
    if (apb_done_cycle - release_cycle > ApbResetBound) begin
      fail($sformatf(
           "APB access started in reset completed %0d cycles after release",
           apb_done_cycle - release_cycle
           ));
    end

    // First AW and AR are waiting when the readies rise
    write_burst(4'd1, 40'h0000, 1, 3'd5, BurstIncr, CacheAlloc, '1);
    read_burst(4'd2, 40'h7_0000, 1, 3'd5, BurstIncr, CacheNoAlloc);

    apb_read(12'h01C, apb_data, apb_waited);
    if (apb_data !== 32'd0) fail($sformatf("STATUS reads %h during tag initialisation", apb_data));
    apb_read(12'h008, apb_data, apb_waited);
    if (apb_data !== CfgPortsValue) fail($sformatf("CFG_PORTS reads %h", apb_data));
    apb_read(12'h00C, apb_data, apb_waited);
    if (apb_data !== CfgSliceValue) fail($sformatf("CFG_SLICE reads %h", apb_data));
    do begin
      apb_read(12'h01C, apb_data, apb_waited);
    end while (apb_data === 32'd0 && cycle < release_cycle + 2 * InitBound);
    if (apb_data !== 32'd1) fail($sformatf("STATUS reads %h after initialisation", apb_data));
    wait_writes();
    wait_reads();
    if (aw_ready_cycle < 0 || aw_ready_cycle - release_cycle > InitBound) begin
      fail($sformatf("aw_ready rose %0d cycles after release", aw_ready_cycle - release_cycle));
    end
    if (ar_ready_cycle < 0 || ar_ready_cycle - release_cycle > InitBound) begin
      fail($sformatf("ar_ready rose %0d cycles after release", ar_ready_cycle - release_cycle));
    end
    $display("readies rose %0d cycles after rst_ni, APB access from reset done after %0d",
             aw_ready_cycle - release_cycle, apb_done_cycle - release_cycle);

    // Allocating full-line writes over 32 lines, both slices
    for (int line = 1; line < 32; line++) begin
      write_burst(4'(line), 40'(line * 64), 1, 3'd5, BurstIncr, CacheAlloc, '1);
    end
    write_burst(4'd3, 40'h0800, 3, 3'd5, BurstIncr, CacheAlloc, '1);
    write_burst(4'd4, 40'h08A0, 1, 3'd5, BurstWrap, CacheAlloc, '1);
    wait_writes();

    // Read them back in several burst forms
    for (int line = 0; line < 32; line++) begin
      read_burst(4'(line % 5), 40'(line * 64), 1, 3'd5, BurstIncr, CacheAlloc);
    end
    read_burst(4'd6, 40'h0800, 3, 3'd5, BurstIncr, CacheAlloc);
    read_burst(4'd6, 40'h0880, 1, 3'd5, BurstIncr, CacheAlloc);
    read_burst(4'd7, 40'h0060, 1, 3'd5, BurstWrap, CacheAlloc);
    read_burst(4'd8, 40'h0108, 5, 3'd3, BurstIncr, CacheAlloc);
    read_burst(4'd9, 40'h0213, 0, 3'd0, BurstIncr, CacheAlloc);
    read_burst(4'd10, 40'h0140, 3, 3'd5, BurstFixed, CacheAlloc);
    wait_reads();

    // Partial writes to resident lines and write-throughs to absent ones
    write_burst(4'd0, 40'h0040, 1, 3'd5, BurstIncr, CacheAlloc, 32'h0F0F_33CC);
    write_burst(4'd1, 40'h0188, 2, 3'd3, BurstIncr, CacheNoAlloc, '1);
    write_burst(4'd2, 40'h2000, 1, 3'd5, BurstIncr, CacheAlloc, 32'hFFFF_0001);
    write_burst(4'd3, 40'h2040, 1, 3'd5, BurstIncr, CacheNoAlloc, '1);
    write_burst(4'd4, 40'h20C4, 0, 3'd2, BurstIncr, CacheNoAlloc, '1);
    wait_writes();
    read_burst(4'd11, 40'h0040, 1, 3'd5, BurstIncr, CacheAlloc);
    read_burst(4'd11, 40'h0180, 1, 3'd5, BurstIncr, CacheAlloc);
    read_burst(4'd12, 40'h2000, 3, 3'd5, BurstIncr, CacheNoAlloc);
    read_burst(4'd13, 40'h20C0, 1, 3'd5, BurstIncr, CacheAlloc);
    wait_reads();

    // Forty lines of one set, so dirty victims are written back and refetched
    set_base = 40'h1F80;
    for (int way = 1; way <= 40; way++) begin
      write_burst(4'(way), set_base + 40'(way) * 40'h2000, 1, 3'd5, BurstIncr, CacheAlloc, '1);
    end
    wait_writes();
    for (int way = 1; way <= 40; way++) begin
      read_burst(4'(way % 3), set_base + 40'(way) * 40'h2000, 1, 3'd5, BurstIncr, CacheAlloc);
    end
    wait_reads();

    // Lines never written, with and without allocation
    for (int line = 0; line < 12; line++) begin
      read_burst(4'(line), 40'h4_0000 + 40'(line * 192), 1, 3'd5, BurstIncr,
                 line[0] ? CacheAlloc : CacheNoAlloc);
    end
    wait_reads();
    repeat (MemLatency + 10) next_cycle();

    if (mem_ar_head != mem_ar_tail || mem_b_head != mem_b_tail || mem_aw_head != mem_aw_tail) begin
      fail("memory transactions still outstanding at the end");
    end
    if (s_rsp.b_valid !== 1'b0 || s_rsp.r_valid !== 1'b0)
      fail("response valid with nothing outstanding");

    $display("%0d cycles, %0d bursts, %0d R beats (%0d bytes) and %0d B checked", cycle,
             aw_count + ar_count, beats_checked, bytes_checked, b_checked);
    $display("%0d memory reads, %0d memory writes, control outputs known in %0d cycles", mem_reads,
             mem_writes, known_cycles);
    if (errors != 0) begin
      $display("FAIL mxl_netlist_tb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS mxl_netlist_tb");
    $finish;
  end

endmodule
