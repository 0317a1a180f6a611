package al1_pkg;

  // line geometry
  localparam int unsigned LineBytes = 128;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned LineWords = LineBytes / 4;
  localparam int unsigned SliceBytes = 32;
  localparam int unsigned SliceBits = SliceBytes * 8;
  localparam int unsigned LineSlices = LineBytes / SliceBytes;

  // addresses and identifiers, sized for the largest swept build
  localparam int unsigned PhysAddrW = 48;
  localparam int unsigned LineOffsetW = $clog2(LineBytes);
  localparam int unsigned LineAddrW = PhysAddrW - LineOffsetW;
  localparam int unsigned MaxWaves = 64;
  localparam int unsigned WaveW = $clog2(MaxWaves);
  localparam int unsigned MaxMshrs = 64;
  localparam int unsigned MaxEpochW = 16;
  localparam int unsigned LinkIdxW = 6;
  localparam int unsigned LinkTagW = LinkIdxW + 1;
  localparam int unsigned MaxLinkBeats = 4;
  localparam int unsigned LinkBeatW = $clog2(MaxLinkBeats);

  // register port
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [WaveW-1:0] wave_t;
  typedef logic [LineBytes-1:0] byte_mask_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineWords-1:0] lane_mask_t;
  typedef logic [LinkTagW-1:0] link_tag_t;

  typedef enum logic [2:0] {
    OP_LOAD    = 3'd0,
    OP_STORE   = 3'd1,
    OP_ATOMIC  = 3'd2,
    OP_ACQUIRE = 3'd3,
    OP_RELEASE = 3'd4
  } op_e;

  typedef enum logic [1:0] {
    SCOPE_WG  = 2'd0,
    SCOPE_DEV = 2'd1,
    SCOPE_SYS = 2'd2
  } scope_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_SMIN = 4'd1,
    AMO_SMAX = 4'd2,
    AMO_UMIN = 4'd3,
    AMO_UMAX = 4'd4,
    AMO_AND  = 4'd5,
    AMO_OR   = 4'd6,
    AMO_XOR  = 4'd7
  } amo_e;

  // front side request
  typedef struct packed {
    line_addr_t line;
    byte_mask_t mask;
    line_data_t data;
    wave_t      wave;
    op_e        op;
    scope_e     scope;
    amo_e       amo;
    logic       amo_wide;
    logic       amo_return;
  } req_t;

  // response port
  typedef struct packed {
    wave_t      wave;
    line_data_t data;
    lane_mask_t lanes;
    logic       error;
  } rsp_t;

  // acquire and release completion lanes
  typedef struct packed {
    wave_t wave;
    logic  error;
  } cpl_t;

  // L2 link
  typedef enum logic [2:0] {
    LINK_READ    = 3'd0,
    LINK_WRITE   = 3'd1,
    LINK_REDUCE  = 3'd2,
    LINK_ATOMIC  = 3'd3,
    LINK_SYS_ACQ = 3'd4,
    LINK_SYS_REL = 3'd5
  } link_kind_e;

  typedef enum logic {
    LINK_RSP_DATA = 1'b0,
    LINK_RSP_ACK  = 1'b1
  } link_rsp_kind_e;

  typedef struct packed {
    link_kind_e kind;
    link_tag_t  tag;
    line_addr_t line;
    amo_e       amo;
    logic       amo_wide;
  } link_req_t;

  typedef struct packed {
    link_tag_t            tag;
    link_rsp_kind_e       kind;
    logic                 error;
    logic [LinkBeatW-1:0] beat;
  } link_rsp_t;

  // internal operation sources entering stage A
  typedef enum logic [3:0] {
    SRC_FRONT     = 4'd0,
    SRC_FILL      = 4'd1,
    SRC_DRAIN     = 4'd2,
    SRC_SWEEP     = 4'd3,
    SRC_RELFLIP   = 4'd4,
    SRC_INVAL     = 4'd5,
    SRC_SYSREL    = 4'd6,
    SRC_AMORET    = 4'd7,
    SRC_CMB_DRAIN = 4'd8
  } src_e;

  // error causes, as seen in the error status register
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_BAD_OP      = 4'd1,
    ERR_BAD_SCOPE   = 4'd2,
    ERR_BAD_AMO     = 4'd3,
    ERR_AMO_ALIGN   = 4'd4,
    ERR_AMO_MASK    = 4'd5,
    ERR_BAD_WAVE    = 4'd6,
    ERR_UNSUPPORTED = 4'd7,
    ERR_LINK_DATA   = 4'd8,
    ERR_LINK_ACK    = 4'd9,
    ERR_LINK_TAG    = 4'd10,
    ERR_LINK_CREDIT = 4'd11,
    ERR_LINK_BEAT   = 4'd12
  } err_cause_e;

  // internal index widths, sized for the largest swept build
  localparam int unsigned MaxSets = 256;
  localparam int unsigned SetW = $clog2(MaxSets);
  localparam int unsigned MaxWays = 16;
  localparam int unsigned WayW = $clog2(MaxWays);
  localparam int unsigned RetIdxW = 7;
  localparam int unsigned RspIdxW = 3;
  localparam int unsigned BufIdxW = 5;

  typedef logic [RetIdxW-1:0] ret_idx_t;
  typedef logic [RspIdxW-1:0] rsp_idx_t;
  typedef logic [BufIdxW-1:0] buf_idx_t;
  typedef logic [MaxEpochW-1:0] epoch_t;

  // operation as it moves through stages A, T and C
  typedef struct packed {
    src_e                src;
    op_e                 op;
    scope_e              scope;
    amo_e                amo;
    logic                amo_wide;
    logic                amo_return;
    logic                illegal;
    err_cause_e          cause;
    wave_t               wave;
    line_addr_t          line;
    byte_mask_t          mask;
    ret_idx_t            ret_entry;
    ret_idx_t            ret_slot;
    logic [LinkIdxW-1:0] link_index;
    rsp_idx_t            rsp_line;
    logic                rsp_error;
  } pipe_op_t;

  // work handed from C to the data banks
  typedef enum logic [2:0] {
    DOP_NONE  = 3'd0,
    DOP_READ  = 3'd1,
    DOP_FILL  = 3'd2,
    DOP_RMW   = 3'd3,
    DOP_ERROR = 3'd4,
    DOP_AMO   = 3'd5
  } dop_kind_e;

  typedef struct packed {
    dop_kind_e       kind;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic            install;
    ret_idx_t        slot;
    rsp_idx_t        rsp_line;
    logic            error;
    byte_mask_t      mask;
    amo_e            amo;
    logic            amo_wide;
    logic            amo_return;
  } data_op_t;

  // a whole line waiting in the response buffer
  typedef struct packed {
    link_tag_t tag;
    rsp_idx_t  line;
    logic      error;
  } fill_t;

  // outbound queue entry, whose write data stay in their buffer until sent
  typedef enum logic [1:0] {
    DATA_NONE = 2'd0,
    DATA_WC   = 2'd1,
    DATA_CMB  = 2'd2
  } data_src_e;

  typedef struct packed {
    link_kind_e          kind;
    line_addr_t          line;
    logic [LinkIdxW-1:0] index;
    data_src_e           data_src;
    amo_e                amo;
    logic                amo_wide;
    wave_t               wave;
  } outq_entry_t;

  // internal work offered to stage A by the store path and the epoch manager
  typedef struct packed {
    src_e            src;
    wave_t           wave;
    line_addr_t      line;
    logic [SetW-1:0] set;
  } int_req_t;

  // control fields from the register block
  typedef struct packed {
    logic [15:0] wc_timeout;
    logic [15:0] cmb_timeout;
    logic [7:0]  sweep_pace;
    logic        irq_enable;
  } ctrl_t;

  // error report into the status register
  typedef struct packed {
    logic       valid;
    err_cause_e cause;
    line_addr_t line;
  } err_event_t;

  // link error before its line is looked up by tag
  typedef struct packed {
    logic       valid;
    err_cause_e cause;
    logic       located;
    link_tag_t  tag;
  } link_err_t;

  // one-cycle events counted by the register block
  typedef struct packed {
    logic hit;
    logic miss;
    logic merge;
    logic advance;
    logic sweep;
    logic acquire_done;
    logic release_done;
    logic reduce_sent;
    logic [5:0] lanes_combined;
  } perf_event_t;

  // link tags, MSHR indices for reads and write tags for the rest
  function automatic link_tag_t read_tag(logic [LinkIdxW-1:0] index);
    return {1'b0, index};
  endfunction

  function automatic link_tag_t write_tag(logic [LinkIdxW-1:0] index);
    return {1'b1, index};
  endfunction

  // lane k is requested when any byte of word k is enabled
  function automatic lane_mask_t lanes_of(byte_mask_t mask);
    lane_mask_t lanes;
    for (int unsigned k = 0; k < LineWords; k++) begin
      lanes[k] = |mask[4*k+:4];
    end
    return lanes;
  endfunction

endpackage
