// Bharuch-L2 shared definitions

package bhr_pkg;

  // Build sizes
`ifdef BHR_CFG_FORMAL
  localparam int unsigned NumSlices = 3;
  localparam int unsigned Tokens = 3;
  localparam int unsigned Ways = 2;
  localparam int unsigned Sets = 1;
  localparam int unsigned NumMshrs = 2;
  localparam int unsigned TargetsPerMshr = 2;
  localparam int unsigned WcbEntries = 2;
  localparam int unsigned ParkEntries = 4;
  localparam int unsigned FilterEntries = 4;
`elsif BHR_CFG_SMALL
  localparam int unsigned NumSlices = 8;
  localparam int unsigned Tokens = 8;
  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = 128;
  localparam int unsigned NumMshrs = 64;
  localparam int unsigned TargetsPerMshr = 8;
  localparam int unsigned WcbEntries = 16;
  localparam int unsigned ParkEntries = 16;
  localparam int unsigned FilterEntries = 256;
`else
  localparam int unsigned NumSlices = 8;
  localparam int unsigned Tokens = 8;
  localparam int unsigned Ways = 16;
  localparam int unsigned Sets = 256;
  localparam int unsigned NumMshrs = 64;
  localparam int unsigned TargetsPerMshr = 8;
  localparam int unsigned WcbEntries = 16;
  localparam int unsigned ParkEntries = 16;
  localparam int unsigned FilterEntries = 256;
`endif

  // Derived sizes
  localparam int unsigned SlicesPerChiplet = 2;
  localparam int unsigned NumChiplets = (NumSlices + SlicesPerChiplet - 1) / SlicesPerChiplet;
  localparam int unsigned SliceIdW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned ChipletIdW = (NumChiplets > 1) ? $clog2(NumChiplets) : 1;
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned MshrIdxW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1;
  localparam int unsigned TargetIdxW = (TargetsPerMshr > 1) ? $clog2(TargetsPerMshr) : 1;
  localparam int unsigned WcbIdxW = (WcbEntries > 1) ? $clog2(WcbEntries) : 1;
  localparam int unsigned ParkIdxW = (ParkEntries > 1) ? $clog2(ParkEntries) : 1;

  // Address split
  localparam int unsigned AddrW = 48;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned SectorBytes = 64;
  localparam int unsigned SectorsPerLine = LineBytes / SectorBytes;
  localparam int unsigned LineOffsetW = $clog2(LineBytes);
  localparam int unsigned SectorOffsetW = $clog2(SectorBytes);
  localparam int unsigned LineAddrW = AddrW - LineOffsetW;
  localparam int unsigned TagW = LineAddrW - ((Sets > 1) ? SetW : 0);
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned SectorBits = SectorBytes * 8;

  // Token counting
  localparam int unsigned TokenCntW = 4;
  localparam int unsigned AttemptW = 2;
  localparam int unsigned MaxRetries = 2;
  localparam int unsigned HoldPasses = 14;
  localparam int unsigned HoldParkedMax = 4;

  // Crossbar port
  localparam int unsigned XbarIdW = 8;
  localparam int unsigned AmoMaxBytes = 8;

  // Ring flow control. Four credits let a home agent send MEMWAIT and replies for several
  // misses of one requester at once, which shortens the hot lines' hand-offs under a burst of
  // misses. The formal build keeps two, so its state stays small.
`ifdef BHR_CFG_FORMAL
  localparam int unsigned CreditsPerSource = 2;
`else
  localparam int unsigned CreditsPerSource = 4;
`endif
  localparam int unsigned EjectEntries = NumSlices * CreditsPerSource;
  localparam int unsigned CreditCntW = $clog2(CreditsPerSource + 1);

  // AXI master
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiUserW = TokenCntW + 1;

  // Registers
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned TimeoutW = 12;
  localparam int unsigned BackoffW = 5;
  localparam int unsigned DefaultTimeout = 96;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [SliceIdW-1:0] slice_id_t;
  typedef logic [NumSlices-1:0] slice_mask_t;

  // Lowest slice of a mask, slice 0 when it is empty
  function automatic slice_id_t lowest_slice(slice_mask_t mask);
    slice_id_t index;
    index = '0;
    for (int i = NumSlices - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = slice_id_t'(i);
      end
    end
    return index;
  endfunction

  typedef logic [ChipletIdW-1:0] chiplet_id_t;
  typedef logic [TokenCntW-1:0] token_cnt_t;
  typedef logic [MshrIdxW-1:0] mshr_idx_t;
  typedef logic [NumMshrs-1:0] mshr_mask_t;

  // MSHR index found by a pick
  typedef struct packed {
    logic      found;
    mshr_idx_t idx;
  } mshr_pick_t;

  // Find the lowest set bit in a tree of two-way picks, one level per index bit
  function automatic mshr_pick_t lowest_mshr(input mshr_mask_t mask);
    localparam int unsigned SearchW = 1 << MshrIdxW;
    logic [SearchW-1:0] found;
    mshr_idx_t idx[SearchW];
    found = '0;
    found[NumMshrs-1:0] = mask;
    for (int unsigned leaf = 0; leaf < SearchW; leaf++) begin
      idx[leaf] = mshr_idx_t'(leaf);
    end
    for (int unsigned width = SearchW >> 1; width >= 1; width >>= 1) begin
      for (int unsigned node = 0; node < width; node++) begin
        idx[node]   = found[2*node] ? idx[2*node] : idx[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], idx: idx[0]};
  endfunction
  typedef logic [WcbIdxW-1:0] wcb_idx_t;
  typedef logic [WcbEntries-1:0] wcb_mask_t;
  typedef logic [XbarIdW-1:0] xbar_id_t;
  typedef logic [SectorBits-1:0] sector_data_t;
  typedef logic [SectorBytes-1:0] sector_mask_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [AttemptW-1:0] attempt_t;

  // Crossbar request and response
  typedef enum logic [2:0] {
    OP_LOAD    = 3'd0,
    OP_STORE   = 3'd1,
    OP_ATOMIC  = 3'd2,
    OP_RELEASE = 3'd3,
    OP_ACQUIRE = 3'd4
  } xbar_op_e;

  typedef enum logic [1:0] {
    SCOPE_WORKGROUP = 2'd0,
    SCOPE_CHIPLET   = 2'd1,
    SCOPE_DEVICE    = 2'd2
  } scope_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_AND  = 4'd1,
    AMO_OR   = 4'd2,
    AMO_XOR  = 4'd3,
    AMO_SMAX = 4'd4,
    AMO_SMIN = 4'd5,
    AMO_UMAX = 4'd6,
    AMO_UMIN = 4'd7,
    AMO_SWAP = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;

  typedef enum logic {
    AMO_SIZE_32 = 1'b0,
    AMO_SIZE_64 = 1'b1
  } amo_size_e;

  typedef struct packed {
    xbar_op_e     op;
    scope_e       scope;
    addr_t        addr;
    sector_mask_t mask;
    sector_data_t data;
    xbar_id_t     id;
    amo_op_e      amo_op;
    amo_size_e    amo_size;
  } xbar_req_t;

  typedef struct packed {
    xbar_id_t     id;
    xbar_op_e     op;
    logic         error;
    sector_data_t data;
  } xbar_rsp_t;

  // Tag entry
  typedef struct packed {
    tag_t       tag;
    token_cnt_t tokens;
    logic       owner;
    logic       dirty;
    logic       data_valid;
  } tag_entry_t;

  localparam int unsigned TagEntryW = $bits(tag_entry_t);

  // Duplicate tag used as a snoop filter
  localparam int unsigned DupTagW = (TagW < 12) ? TagW : 12;

  typedef struct packed {
    logic [DupTagW-1:0] partial_tag;
    token_cnt_t         tokens;
    logic               owner;
  } dup_tag_t;

  // Ring request class
  typedef enum logic [1:0] {
    REQ_GETS   = 2'd0,
    REQ_GETX   = 2'd1,
    REQ_PACT   = 2'd2,
    REQ_PDEACT = 2'd3
  } ring_req_kind_e;

  typedef struct packed {
    ring_req_kind_e kind;
    slice_mask_t    dest;
    line_t          line;
    slice_id_t      requester;
    attempt_t       attempt;
    logic           sector;
  } ring_req_msg_t;

  // Slot reservation travels with a ring slot whether or not it carries a flit. The stop field
  // is one bit wider than a slice id, so a die-to-die link can mark a bubble with a code that no
  // slice matches. No stop injects into a bubble, takes it over or clears it.
  localparam int unsigned RsvStopW = SliceIdW + 1;
  typedef logic [RsvStopW-1:0] rsv_stop_t;
  localparam rsv_stop_t RsvLinkBubble = '1;

  typedef struct packed {
    logic      valid;
    rsv_stop_t stop;
  } slot_rsv_t;

  localparam slot_rsv_t SlotBubble = '{valid: 1'b1, stop: RsvLinkBubble};

  // Reservation held by this stop
  function automatic logic rsv_held_by(slot_rsv_t rsv, slice_id_t stop);
    return rsv.valid && (rsv.stop == {1'b0, stop});
  endfunction

  function automatic logic rsv_is_bubble(slot_rsv_t rsv);
    return rsv.valid && (rsv.stop == RsvLinkBubble);
  endfunction

  typedef struct packed {
    logic          valid;
    ring_req_msg_t msg;
    slot_rsv_t     rsv;
  } ring_req_t;

  // Ring response class
  typedef enum logic [1:0] {
    RSP_TOK     = 2'd0,
    RSP_MEMWAIT = 2'd1,
    RSP_MEMDONE = 2'd2
  } ring_rsp_kind_e;

  typedef enum logic {
    AGENT_CACHE = 1'b0,
    AGENT_HOME  = 1'b1
  } agent_e;

  typedef struct packed {
    ring_rsp_kind_e kind;
    slice_id_t      dest;
    agent_e         agent;
    slice_id_t      src;
    line_t          line;
    token_cnt_t     count;
    logic           owner;
    logic           dirty;
    logic           has_data;
    logic           memory;
    logic           error;
    logic           first_sector;
  } rsp_hdr_t;

  // Response slots come in pairs marked by pair_head, stamped by slice 0's stop. Every packet
  // takes a whole pair, so a head never lacks room for its tail.
  typedef struct packed {
    logic         pair_head;
    logic         valid;
    logic         last;
    rsp_hdr_t     hdr;
    sector_data_t data;
    slot_rsv_t    rsv;
  } ring_rsp_t;

  // Whole response packet inside the slice, data in line order
  typedef struct packed {
    rsp_hdr_t   hdr;
    line_data_t data;
  } rsp_pkt_t;

  // Ring credit class, returned to the slice that sent a response
  typedef struct packed {
    logic      valid;
    slice_id_t dest;
    slice_id_t src;
    agent_e    agent;
    slot_rsv_t rsv;
  } ring_crd_t;

  // AXI user bits carry memory's tokens
  typedef struct packed {
    logic       owner;
    token_cnt_t count;
  } axi_user_t;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // MSHR target: a load or an atomic waiting on the line
  typedef struct packed {
    xbar_id_t                   id;
    xbar_op_e                   op;
    scope_e                     scope;
    logic                       sector;
    logic [SectorOffsetW-1:0]   offset;
    amo_op_e                    amo_op;
    amo_size_e                  amo_size;
    logic [AmoMaxBytes*8-1:0]   operand;
    logic [AmoMaxBytes*8-1:0]   compare;
  } mshr_target_t;

  typedef enum logic {
    NEED_READ  = 1'b0,
    NEED_WRITE = 1'b1
  } need_e;

  // MSHR state seen by the pipeline at P2
  typedef struct packed {
    logic      hit;
    mshr_idx_t idx;
    need_e     need;
    logic      targets_full;
    logic      in_hold;
    logic      error;
    way_t      way;
  } mshr_view_t;

  // Request as it leaves the front end for the pipeline
  typedef struct packed {
    xbar_req_t req;
    logic      epoch;
  } fe_req_t;

  // Why a parked request waits
  typedef enum logic [1:0] {
    PARK_ON_MSHR  = 2'd0,
    PARK_ANY_MSHR = 2'd1,
    PARK_ON_WCB   = 2'd2
  } park_cause_e;

  // Pipeline sources, highest priority first
  typedef enum logic [2:0] {
    SRC_RSP   = 3'd0,
    SRC_HOLD  = 3'd1,
    SRC_PFWD  = 3'd2,
    SRC_SNOOP = 3'd3,
    SRC_DRAIN = 3'd4,
    SRC_XBAR  = 3'd5
  } pipe_src_e;

  // Replay issued by an MSHR in its hold
  typedef enum logic [1:0] {
    HOLD_TARGET = 2'd0,
    HOLD_DRAIN  = 2'd1,
    HOLD_RETRY  = 2'd2
  } hold_kind_e;

  typedef struct packed {
    hold_kind_e       kind;
    logic             error;
    mshr_idx_t        idx;
    line_t            line;
    way_t             way;
    logic [TargetIdxW-1:0] slot;
    mshr_target_t     target;
  } hold_op_t;

  // Persistent forward request for the pipeline
  typedef struct packed {
    line_t     line;
    slice_id_t winner;
  } pfwd_t;

  // Persistent table entry
  typedef struct packed {
    logic  valid;
    line_t line;
    logic  marked;
  } ptable_entry_t;

  // Error log
  typedef enum logic [2:0] {
    ERR_NONE       = 3'd0,
    ERR_AXI_READ   = 3'd1,
    ERR_AXI_WRITE  = 3'd2,
    ERR_TOKEN_OVER = 3'd3,
    ERR_TWO_OWNERS = 3'd4,
    ERR_WCB_LOST   = 3'd5
  } err_kind_e;

  typedef struct packed {
    logic      valid;
    err_kind_e kind;
    line_t     line;
  } err_event_t;

  // Operation as it moves down the slice pipeline
  typedef struct packed {
    logic                  valid;
    pipe_src_e             src;
    logic                  replay;
    logic                  replay_hold;
    park_cause_e           replay_cause;
    logic                  replay_error;
    logic [ParkIdxW-1:0]   slot;
    line_t                 line;
    set_t                  set;
    logic                  epoch;
    xbar_op_e              op;
    scope_e                scope;
    addr_t                 addr;
    sector_mask_t          mask;
    xbar_id_t              id;
    amo_op_e               amo_op;
    amo_size_e             amo_size;
    hold_kind_e            hold_kind;
    logic                  hold_error;
    mshr_idx_t             hold_idx;
    way_t                  hold_way;
    logic [TargetIdxW-1:0] hold_slot;
    mshr_target_t          tgt;
    rsp_hdr_t              rsp;
    ring_req_kind_e        snp_kind;
    slice_id_t             peer;
    logic                  snp_sector;
    wcb_idx_t              drain_idx;
    logic                  rslot;
    logic                  crsv;
    logic                  evq;
    logic                  rmw;
  } pipe_op_t;

  // Work decided at P2 for P3 and P4
  typedef struct packed {
    way_t       way;
    logic       tag_we;
    tag_entry_t tag;
    logic       state;
    mshr_idx_t  state_idx;
    logic       plru;
    logic       rmw_write;
    logic       amo;
    logic       respond;
    logic       respond_error;
    logic       bypass;
    logic       wrd;
    wcb_idx_t   wcb_idx;
    logic       mmemwait;
    logic       mmemdone;
    logic       mmemerr;
    logic       cpush;
    logic       evict;
    rsp_hdr_t   hdr;
    logic       push_payload;
    err_kind_e  err;
    logic       stay;
    line_mask_t wmask;
  } pipe_act_t;

  // Configuration from the registers
  typedef struct packed {
    logic [TimeoutW-1:0] timeout;
    logic [BackoffW-1:0] backoff_mask;
    logic                predictor_en;
    logic                atomics_en;
  } cfg_t;

  // Performance events, each registered in its unit before it is counted
  localparam int unsigned NumPerfCounters = 19;

  typedef struct packed {
    logic read_hit;
    logic load_forward;
    logic atomic;
    logic persist_fwd;
    logic snoop_tokens;
  } pipe_events_t;

  typedef struct packed {
    logic      req_first;
    logic      req_retry;
    logic      pred_unicast;
    logic      pred_fallback;
    logic      met;
    mshr_idx_t met_idx;
  } mshr_events_t;

  typedef struct packed {logic filtered;} snoop_events_t;

  typedef struct packed {
    logic      persist_fwd;
    slice_id_t dest;
  } home_events_t;

  // Events taken between the units of the cache agent
  typedef struct packed {
    logic      read_miss;
    logic      load_join;
    logic      store_merge;
    logic      wcb_drain;
    logic      alloc;
    mshr_idx_t alloc_idx;
  } cache_events_t;

  // Every event the counters take, as the slice gathers them
  typedef struct packed {
    pipe_events_t      pipe;
    mshr_events_t      mshr;
    snoop_events_t     snoop;
    home_events_t      home;
    cache_events_t     cache;
    logic              writeback;
    logic              token_return;
    logic              persist_act;
    logic [MshrIdxW:0] mshr_busy;
  } perf_events_t;

  // Home slice: XOR fold of the line address, folded once more when the slice count is not a power of two
  function automatic slice_id_t home_slice(line_t line);
    logic [SliceIdW-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < LineAddrW; i++) begin
      fold[i%SliceIdW] ^= line[i];
    end
    if ({1'b0, fold} >= (SliceIdW + 1)'(NumSlices)) begin
      fold = fold - SliceIdW'(NumSlices);
    end
    return fold;
  endfunction

  // Chiplet whose memory holds the line
  function automatic chiplet_id_t home_chiplet(line_t line);
    slice_id_t home;
    home = home_slice(line);
    return chiplet_id_t'(home >> 1);
  endfunction

  // Slice of a chiplet that caches the line (same parity as its home)
  function automatic slice_id_t cache_slice(chiplet_id_t chiplet, line_t line);
    slice_id_t home;
    home = home_slice(line);
    return slice_id_t'({chiplet, home[0]});
  endfunction

  // Set index: low line bits XOR a fold of the tag, so the line is rebuilt from tag and set
  function automatic set_t set_index(line_t line);
    set_t index;
    if (Sets == 1) begin
      return '0;
    end
    index = line[SetW-1:0];
    for (int unsigned i = SetW; i < LineAddrW; i++) begin
      index[(i-SetW)%SetW] ^= line[i];
    end
    return index;
  endfunction

  function automatic tag_t line_tag(line_t line);
    return tag_t'(line >> ((Sets > 1) ? SetW : 0));
  endfunction

  function automatic line_t line_from(tag_t tag, set_t set);
    line_t line;
    if (Sets == 1) begin
      return line_t'(tag);
    end
    line = line_t'(tag) << SetW;
    line[SetW-1:0] = set;
    for (int unsigned i = SetW; i < LineAddrW; i++) begin
      line[(i-SetW)%SetW] ^= line[i];
    end
    return line;
  endfunction

  function automatic line_t addr_line(addr_t addr);
    return addr[AddrW-1:LineOffsetW];
  endfunction

  function automatic logic addr_sector(addr_t addr);
    return addr[SectorOffsetW];
  endfunction

  function automatic logic [DupTagW-1:0] dup_partial(tag_t tag);
    return tag[DupTagW-1:0];
  endfunction

  // Ring direction: clockwise when the destination is no further that way
  function automatic logic route_clockwise(slice_id_t src, slice_id_t dst);
    int distance;
    distance = int'(dst) - int'(src);
    if (distance < 0) begin
      distance = distance + int'(NumSlices);
    end
    return distance <= int'(NumSlices / 2);
  endfunction

endpackage
