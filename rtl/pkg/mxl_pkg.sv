// Configuration, address map and the structs that pass between units.
package mxl_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumPorts;        // ingress AXI4 subordinate ports
    int unsigned NumSlices;
    int unsigned NumMemPorts;     // two slices share one memory port
    int unsigned NumSets;         // per slice
    int unsigned NumWays;
    int unsigned LineBytes;
    int unsigned AddrWidth;
    int unsigned DataWidth;       // AXI data and one line half
    int unsigned NumIds;          // AXI IDs per ingress port
    int unsigned MaxTxns;         // outstanding bursts per ingress port
    int unsigned RobLines;        // reorder-buffer line slots per port
    int unsigned NumMshrs;        // per slice
    int unsigned NumWbb;          // write-back buffer entries per slice
    int unsigned NumWpt;          // write-pending table entries per slice
    int unsigned NumPartitions;
    int unsigned NumStreams;      // prefetch streams per ingress port
    int unsigned NumExcl;         // exclusive-monitor reservations
    int unsigned NumPoison;       // poison-table entries per slice
    int unsigned ReplayDepth;     // replay-queue entries per slice
    int unsigned XbarReqDepth;    // per-source request queue at a slice input
    int unsigned XbarWdataDepth;  // per-source write-data queue at a slice input, in flits
    int unsigned WdataPortLines;  // slice write-data lines per source port, see mxl_slice
    int unsigned XbarRspDepth;    // per-slice response queue at a port end
    int unsigned MemWrDepth;      // writes a memory port holds per slice
    int unsigned PwrGroupWays;    // ways that share data macros, one power-down output each
  } mxl_cfg_t;

  localparam mxl_cfg_t MxlFullCfg = '{
      NumPorts: 4,
      NumSlices: 8,
      NumMemPorts: 4,
      NumSets: 1024,
      NumWays: 16,
      LineBytes: 64,
      AddrWidth: 40,
      DataWidth: 256,
      NumIds: 16,
      MaxTxns: 64,
      RobLines: 32,
      NumMshrs: 48,
      NumWbb: 16,
      NumWpt: 48,
      NumPartitions: 16,
      NumStreams: 16,
      NumExcl: 16,
      NumPoison: 8,
      ReplayDepth: 16,
      XbarReqDepth: 2,
      XbarWdataDepth: 2,
      WdataPortLines: 16,
      XbarRspDepth: 2,
      MemWrDepth: 48,
      PwrGroupWays: 2
  };

  // Two 64 KB slices behind one memory port; counts other than the slice
  // geometry are cut down so that the block fits the layout flow.
  localparam mxl_cfg_t MxlLayoutCfg = '{
      NumPorts: 1,
      NumSlices: 2,
      NumMemPorts: 1,
      NumSets: 64,
      NumWays: 16,
      LineBytes: 64,
      AddrWidth: 40,
      DataWidth: 256,
      NumIds: 16,
      MaxTxns: 8,
      RobLines: 8,
      NumMshrs: 8,
      NumWbb: 8,
      NumWpt: 8,
      NumPartitions: 16,
      NumStreams: 4,
      NumExcl: 4,
      NumPoison: 8,
      ReplayDepth: 4,
      XbarReqDepth: 2,
      XbarWdataDepth: 2,
      WdataPortLines: 8,
      XbarRspDepth: 2,
      MemWrDepth: 8,
      PwrGroupWays: 4
  };

`ifdef MXL_LAYOUT
  localparam mxl_cfg_t MxlCfg = MxlLayoutCfg;
`else
  localparam mxl_cfg_t MxlCfg = MxlFullCfg;
`endif

  // DERIVED WIDTHS
  localparam int unsigned AddrW = MxlCfg.AddrWidth;
  localparam int unsigned DataW = MxlCfg.DataWidth;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BytesPerLine = MxlCfg.LineBytes;
  localparam int unsigned BytesPerHalf = BytesPerLine / 2;
  localparam int unsigned OffsetW = $clog2(BytesPerLine);
  localparam int unsigned LineW = AddrW - OffsetW;  // line address
  localparam int unsigned SliceW = $clog2(MxlCfg.NumSlices);
  localparam int unsigned SetW = $clog2(MxlCfg.NumSets);
  localparam int unsigned TagW = LineW - SliceW - SetW;
  localparam int unsigned WayW = $clog2(MxlCfg.NumWays);
  localparam int unsigned PortW = (MxlCfg.NumPorts > 1) ? $clog2(MxlCfg.NumPorts) : 1;
  localparam int unsigned MemPortW = (MxlCfg.NumMemPorts > 1) ? $clog2(MxlCfg.NumMemPorts) : 1;
  localparam int unsigned IdW = $clog2(MxlCfg.NumIds);
  localparam int unsigned PartW = $clog2(MxlCfg.NumPartitions);
  localparam int unsigned RobSlotW = $clog2(MxlCfg.RobLines);
  localparam int unsigned TxnW = $clog2(MxlCfg.MaxTxns);
  localparam int unsigned RspTagW = (RobSlotW > TxnW) ? RobSlotW : TxnW;
  localparam int unsigned MshrW = $clog2(MxlCfg.NumMshrs);
  localparam int unsigned WbbW = $clog2(MxlCfg.NumWbb);
  localparam int unsigned WptW = $clog2(MxlCfg.NumWpt);
  // A write-back is named by its write-pending entry, which outlives the WBB entry
  localparam int unsigned MemIdxW = (MshrW > WptW) ? MshrW : WptW;
  localparam int unsigned SlicesPerMemPort = MxlCfg.NumSlices / MxlCfg.NumMemPorts;
  localparam int unsigned MemSliceW = (SlicesPerMemPort > 1) ? $clog2(SlicesPerMemPort) : 1;
  localparam int unsigned MemIdW = MemSliceW + 1 + MemIdxW;
  localparam int unsigned QuotaW = $clog2(MxlCfg.NumSets * MxlCfg.NumWays + 1);
  localparam int unsigned MshrCntW = $clog2(MxlCfg.NumMshrs + 1);
  localparam int unsigned EccW = 10;  // SECDED check bits per half
  localparam int unsigned UserW = PartW;  // AxUSER carries the partition
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned PwrGroups = MxlCfg.NumWays / MxlCfg.PwrGroupWays;

  // ADDRESS MAP
  typedef logic [LineW-1:0] line_addr_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SliceW-1:0] slice_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [PartW-1:0] part_t;

  // XOR of every SliceW-bit group of the line address above the slice bits;
  // the last group may be short.
  function automatic slice_t mxl_fold(line_addr_t line);
    slice_t fold;
    fold = '0;
    for (int unsigned bit_idx = SliceW; bit_idx < LineW; bit_idx++) begin
      fold[(bit_idx-SliceW)%SliceW] ^= line[bit_idx];
    end
    return fold;
  endfunction

  function automatic slice_t mxl_slice_of(line_addr_t line, logic hash_plain);
    return hash_plain ? line[SliceW-1:0] : (line[SliceW-1:0] ^ mxl_fold(line));
  endfunction

  function automatic set_t mxl_set_of(line_addr_t line);
    return line[SliceW+:SetW];
  endfunction

  function automatic tag_t mxl_tag_of(line_addr_t line);
    return line[SliceW+SetW+:TagW];
  endfunction

  // Rebuilds the line address of a tag entry; the fold is invertible because
  // it reads only the bits above the slice field.
  function automatic line_addr_t mxl_line_of(tag_t tag, set_t set, slice_t slice, logic hash_plain);
    line_addr_t line;
    line = {tag, set, slice};
    if (!hash_plain) line[SliceW-1:0] = slice ^ mxl_fold(line);
    return line;
  endfunction

  // AXI4 AND APB4
  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    axi_burst_e       burst;
    logic             lock;
    logic [3:0]       cache;
    logic [2:0]       prot;
    logic [3:0]       qos;
    logic [3:0]       region;
    logic [UserW-1:0] user;
  } axi_s_ax_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } axi_w_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    axi_resp_e      resp;
  } axi_s_b_t;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [DataW-1:0] data;
    axi_resp_e        resp;
    logic             last;
  } axi_s_r_t;

  typedef struct packed {
    axi_s_ax_t aw;
    logic      aw_valid;
    axi_w_t    w;
    logic      w_valid;
    logic      b_ready;
    axi_s_ax_t ar;
    logic      ar_valid;
    logic      r_ready;
  } axi_s_req_t;

  typedef struct packed {
    logic     aw_ready;
    logic     ar_ready;
    logic     w_ready;
    logic     b_valid;
    axi_s_b_t b;
    logic     r_valid;
    axi_s_r_t r;
  } axi_s_rsp_t;

  typedef struct packed {
    logic [MemIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    logic [7:0]        len;
    logic [2:0]        size;
    axi_burst_e        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
    logic [3:0]        region;
    logic [UserW-1:0]  user;
  } axi_m_ax_t;

  typedef struct packed {
    logic [MemIdW-1:0] id;
    axi_resp_e         resp;
  } axi_m_b_t;

  typedef struct packed {
    logic [MemIdW-1:0] id;
    logic [DataW-1:0]  data;
    axi_resp_e         resp;
    logic              last;
  } axi_m_r_t;

  typedef struct packed {
    axi_m_ax_t aw;
    logic      aw_valid;
    axi_w_t    w;
    logic      w_valid;
    logic      b_ready;
    axi_m_ax_t ar;
    logic      ar_valid;
    logic      r_ready;
  } axi_m_req_t;

  typedef struct packed {
    logic     aw_ready;
    logic     ar_ready;
    logic     w_ready;
    logic     b_valid;
    axi_m_b_t b;
    logic     r_valid;
    axi_m_r_t r;
  } axi_m_rsp_t;

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0]          pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                pready;
    logic [ApbDataW-1:0] prdata;
    logic                pslverr;
  } apb_rsp_t;

  // LINE REQUEST, INGRESS TO SLICE
  typedef enum logic [1:0] {
    ReqRead     = 2'd0,
    ReqWrite    = 2'd1,
    ReqPrefetch = 2'd2
  } req_op_e;

  // A write request is sent once all of its data has been assembled, so its
  // byte mask is the union of the piece's strobes. A read's mask holds the
  // bytes its beats need.
  typedef struct packed {
    req_op_e                 op;
    line_addr_t              line;
    logic [PortW-1:0]        port;
    logic [RspTagW-1:0]      rsp_tag;    // ROB slot for a read, burst tracker for a write
    logic                    crit_half;
    logic [BytesPerLine-1:0] mask;
    part_t                   part;
    logic                    alloc;      // allocate hint from AxCACHE
    logic                    excl;
    logic [IdW-1:0]          axi_id;
  } line_req_t;

  // One flit per line half that carries a strobe, half 0 first; last marks
  // the final flit of the line.
  typedef struct packed {
    logic [PortW-1:0] port;
    logic             half;
    logic             last;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
  } wdata_t;

  typedef struct packed {
    slice_t    slice;
    line_req_t req;
  } xbar_req_t;

  typedef struct packed {
    slice_t slice;
    wdata_t wdata;
  } xbar_wdata_t;

  // RESPONSE, SLICE TO REORDER BUFFER
  typedef enum logic {
    RspRead  = 1'b0,
    RspWrite = 1'b1
  } rsp_kind_e;

  typedef struct packed {
    rsp_kind_e          kind;
    logic [RspTagW-1:0] rsp_tag;
    logic               half;
    logic               last;     // final beat of the line request
    axi_resp_e          resp;
    logic [DataW-1:0]   data;
  } rsp_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    rsp_t             rsp;
  } xbar_rsp_t;

  // MEMORY REQUEST AND RETURN, SLICE TO MEMORY PORT
  typedef enum logic {
    MemSrcMshr = 1'b0,
    MemSrcWbb  = 1'b1   // write-back, named by its write-pending entry
  } mem_src_e;

  // A read is a two-beat WRAP burst from the critical half; a write is a
  // two-beat INCR burst whose data the port pulls from the slice in order.
  typedef struct packed {
    logic               write;
    line_addr_t         line;
    logic               crit_half;
    mem_src_e           src;
    logic [MemIdxW-1:0] idx;
  } mem_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } mem_wbeat_t;

  typedef struct packed {
    logic               write;  // B when set, R beat otherwise
    mem_src_e           src;
    logic [MemIdxW-1:0] idx;
    axi_resp_e          resp;
    logic               last;
    logic [DataW-1:0]   data;
  } mem_rsp_t;

  // EXCLUSIVE MONITOR
  typedef struct packed {
    logic             write;
    logic             excl;
    logic [PortW-1:0] port;
    logic [IdW-1:0]   axi_id;
    line_addr_t       line;
  } excl_tap_t;

  // Verdicts return to a slice in the order of its exclusive-write taps.
  typedef struct packed {logic pass;} excl_verdict_t;

  // MAINTENANCE
  typedef enum logic [1:0] {
    MaintClean           = 2'd1,
    MaintInvalidate      = 2'd2,
    MaintCleanInvalidate = 2'd3
  } maint_op_e;

  typedef enum logic [2:0] {
    ScopeLine       = 3'd0,
    ScopePartition  = 3'd1,
    ScopeSetWay     = 3'd2,
    ScopeAll        = 3'd3,
    ScopeWayDisable = 3'd4,
    ScopeTrim       = 3'd5,
    ScopeRange      = 3'd6   // a range larger than the cache, run as a walk
  } maint_scope_e;

  // Steps of one operation as a slice sees them. Begin and End go to every
  // slice, and Line only to the slice that owns the line.
  typedef enum logic [1:0] {
    MaintBegin = 2'd0,  // record the write-backs, and walk the sets of a walk scope
    MaintLine  = 2'd1,
    MaintEnd   = 2'd2   // record again, then wait for those write-backs
  } maint_step_e;

  typedef struct packed {
    maint_op_e                 op;
    maint_scope_e              scope;
    line_addr_t                line;
    part_t                     part;
    set_t                      set;
    way_t                      way;
    logic [MxlCfg.NumWays-1:0] ways;
    maint_step_e               step;
    slice_t                    slice;  // the one slice of a set-and-way operation
    line_addr_t                last;   // last line of a range walk, which starts at line
  } maint_cmd_t;

  // Operation started from the registers, control to engine
  typedef struct packed {
    maint_op_e                 op;
    maint_scope_e              scope;
    line_addr_t                first;
    line_addr_t                last;
    part_t                     part;
    slice_t                    slice;
    set_t                      set;
    way_t                      way;
    logic [MxlCfg.NumWays-1:0] ways;   // ways newly disabled, for ScopeWayDisable
  } maint_req_t;

  typedef struct packed {
    logic                      busy;
    logic                      done;         // one cycle at completion
    logic                      wb_error;     // one cycle: a write-back of the operation failed
    logic                      trim_busy;
    logic [MxlCfg.NumWays-1:0] ways_walked;  // disabled ways whose walk has completed
    logic [PwrGroups-1:0]      pwr_down;
  } maint_status_t;

  // PREFETCH
  // Demand read line of an ingress port, after the split and before the hash
  typedef struct packed {
    line_addr_t     line;
    part_t          part;
    logic [IdW-1:0] axi_id;
  } pf_train_t;

  typedef struct packed {
    line_addr_t line;
    part_t      part;
  } pf_req_t;

  // CONFIGURATION BROADCAST
  typedef enum logic [1:0] {
    InsertDuel   = 2'd0,
    InsertNormal = 2'd1,
    InsertLow    = 2'd2
  } insert_policy_e;

  typedef struct packed {
    logic [MxlCfg.NumWays-1:0] way_mask;
    logic [QuotaW-1:0]         quota;     // lines per slice
    insert_policy_e            insert;
  } part_cfg_t;

  typedef struct packed {
    logic                                 hash_plain;
    logic [MxlCfg.NumWays-1:0]            way_disable;
    part_cfg_t [MxlCfg.NumPartitions-1:0] part;
    logic                                 pf_enable;
    logic [7:0]                           pf_distance;
    logic [MshrCntW-1:0]                  mshr_threshold;
    logic [7:0]                           wr_high;
    logic [7:0]                           wr_low;
    logic [11:0]                          wr_age;
    logic                                 scrub_enable;
    logic [19:0]                          scrub_interval;
    logic [3:0]                           age_limit;
    logic [15:0]                          pwr_wake;        // cycles from power-up to allocation
  } cfg_bcast_t;

  // EVENTS AND ERRORS
  typedef struct packed {
    logic  hit;
    logic  miss;
    logic  prefetch;
    part_t part;
    logic  evict;
    part_t evict_part;
    logic  pf_hit;      // demand read that found a prefetched line
  } event_t;

  typedef enum logic [3:0] {
    ErrEccCorrected   = 4'd0,
    ErrEccCleanUncorr = 4'd1,
    ErrEccDirtyUncorr = 4'd2,
    ErrPoisonRead     = 4'd3,
    ErrPoisonFull     = 4'd4,
    ErrTagParity      = 4'd5,
    ErrFillResp       = 4'd6,
    ErrWriteThruResp  = 4'd7,
    ErrWriteBackResp  = 4'd8
  } err_kind_e;

  typedef struct packed {
    err_kind_e       kind;
    line_addr_t      line;
    set_t            set;
    way_t            way;
    logic            half;
    axi_resp_e       resp;
    logic [EccW-1:0] syndrome;
  } err_t;

endpackage
