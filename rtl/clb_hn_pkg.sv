// Home node types

package clb_hn_pkg;

  import clb_pkg::*;
  import clb_link_pkg::*;

  // Largest cache port count of any build
  localparam int MAX_CPU = 4;

  // Home tracker index, carried in dbid and snoop transaction IDs
  localparam int HT_IDX_W = 7;

  // Port number: cache port bit above the index
  localparam int PORT_IDX_W = 2;

  // Snoop filter entry, one 39-bit word per way; the tag keeps every line bit above one set bit
  localparam int SF_TAG_W = LINE_ADDR_W - 1;
  localparam int SF_ENTRY_W = SF_TAG_W + 2 + MAX_CPU;
  localparam int MAX_WAYS = 8;

  // Memory port
  localparam int MEM_ID_W = HT_IDX_W;
  localparam int MEM_USER_W = 1 + MASTER_W + TAG_W;

  // Receive credits the home hands out on each channel
  localparam int IO_TXREQ_CREDITS = 8;
  localparam int IO_TXDAT_CREDITS = 8;
  localparam int IO_TXRSP_CREDITS = 4;
  localparam int CPU_TXREQ_CREDITS = 4;
  localparam int CPU_TXDAT_CREDITS = 8;
  localparam int CPU_TXRSP_CREDITS = 8;

  // Cache line states
  typedef enum logic [1:0] {
    CS_I  = 2'd0,
    CS_SC = 2'd1,
    CS_UC = 2'd2,
    CS_UD = 2'd3
  } cache_state_e;

  // Cache TXREQ opcodes
  typedef enum logic [2:0] {
    CREQ_NONE           = 3'd0,
    CREQ_READ_SHARED    = 3'd1,
    CREQ_READ_UNIQUE    = 3'd2,
    CREQ_CLEAN_UNIQUE   = 3'd3,
    CREQ_WRITE_BACK     = 3'd4,
    CREQ_EVICT          = 3'd5,
    CREQ_READ_NO_SNOOP  = 3'd6,
    CREQ_WRITE_NO_SNOOP = 3'd7
  } creq_op_e;

  // Cache TXREQ
  typedef struct packed {
    creq_op_e               op;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic                   non_secure;
  } creq_t;

  // Cache TXDAT kinds
  typedef enum logic {
    CDAT_WRITE = 1'b0,
    CDAT_SNOOP = 1'b1
  } cdat_kind_e;

  // Cache TXDAT header; id is the dbid of a write or the snoop's transaction ID
  typedef struct packed {
    cdat_kind_e            kind;
    logic [DBID_W-1:0]     id;
    logic [BEAT_NUM_W-1:0] beat;
    logic                  last;
    logic                  dirty;
    logic                  cancel;
  } cdat_t;

  // Cache TXRSP kinds
  typedef enum logic {
    CRSP_COMP_ACK = 1'b0,
    CRSP_SNP_RESP = 1'b1
  } crsp_kind_e;

  // Cache TXRSP; id is the dbid of a CompAck or the snoop's transaction ID
  typedef struct packed {
    crsp_kind_e        kind;
    logic [DBID_W-1:0] id;
    cache_state_e      state;
    logic              data;
  } crsp_t;

  // Snoop opcodes
  typedef enum logic [1:0] {
    SNP_NONE   = 2'd0,
    SNP_ONCE   = 2'd1,
    SNP_SHARED = 2'd2,
    SNP_UNIQUE = 2'd3
  } snp_op_e;

  // Cache RXSNP
  typedef struct packed {
    snp_op_e                op;
    logic [DBID_W-1:0]      txn_id;
    logic [LINE_ADDR_W-1:0] line;
  } csnp_t;

  // Cache RXRSP kinds
  typedef enum logic {
    CHRSP_COMP        = 1'b0,
    CHRSP_WRITE_GRANT = 1'b1
  } chrsp_kind_e;

  // Cache RXRSP
  typedef struct packed {
    chrsp_kind_e         kind;
    logic [TXN_ID_W-1:0] txn_id;
    logic [DBID_W-1:0]   dbid;
    cache_state_e        state;
    logic                err;
  } chrsp_t;

  // Cache RXDAT header; data travels beside it
  typedef struct packed {
    logic [TXN_ID_W-1:0]   txn_id;
    logic [DBID_W-1:0]     dbid;
    cache_state_e          state;
    logic [BEAT_NUM_W-1:0] beat;
    logic                  err;
    logic                  last;
  } chdat_t;

  // Transactions of the home, from both kinds of port and its own evictions
  typedef enum logic [3:0] {
    HOP_READ_ONCE         = 4'd0,
    HOP_READ_NO_SNOOP     = 4'd1,
    HOP_WRITE_UNIQUE_FULL = 4'd2,
    HOP_WRITE_UNIQUE_PTL  = 4'd3,
    HOP_WRITE_NO_SNOOP    = 4'd4,
    HOP_READ_SHARED       = 4'd5,
    HOP_READ_UNIQUE       = 4'd6,
    HOP_CLEAN_UNIQUE      = 4'd7,
    HOP_WRITE_BACK        = 4'd8,
    HOP_EVICT             = 4'd9,
    HOP_SF_EVICT          = 4'd10
  } hn_op_e;

  // Port number
  typedef struct packed {
    logic                  cpu;
    logic [PORT_IDX_W-1:0] idx;
  } hn_port_t;

  // A request as a port queue offers it
  typedef struct packed {
    hn_op_e                 op;
    hn_port_t               port;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
  } hn_req_t;

  // A request with its tracker, as ingress hands it to the pipeline
  typedef struct packed {
    hn_req_t             req;
    logic [HT_IDX_W-1:0] htid;
  } hn_acc_t;

  // Snoop filter entry
  typedef struct packed {
    logic [SF_TAG_W-1:0] tag;
    logic                valid;
    logic                uniq;
    logic [MAX_CPU-1:0]  present;
  } sf_entry_t;

  // Data beat into the buffer; data and byte enables travel beside it. A beat of the requester's
  // own write (own) overrides every byte it enables; snoop and memory data fill only the bytes that
  // no own write has enabled.
  typedef struct packed {
    logic [HT_IDX_W-1:0]   htid;
    logic [BEAT_NUM_W-1:0] beat;
    logic                  last;
    logic                  own;
    logic                  snoop;
    logic                  dirty;
    logic                  cancel;
    logic                  err;
  } hn_beat_t;

  // Memory request of a tracker
  typedef struct packed {
    logic [HT_IDX_W-1:0]    htid;
    logic [LINE_ADDR_W-1:0] line;
    logic [MEM_USER_W-1:0]  user;
    logic                   non_secure;
  } hn_mem_req_t;

  // Snoop request of a tracker
  typedef struct packed {
    logic [HT_IDX_W-1:0]    htid;
    snp_op_e                op;
    logic [LINE_ADDR_W-1:0] line;
    logic [MAX_CPU-1:0]     targets;
  } hn_snp_req_t;

  // Snoop response as a cache port passes it on
  typedef struct packed {
    logic [HT_IDX_W-1:0] htid;
    cache_state_e        state;
    logic                data;
  } hn_snprsp_t;

  // Response kinds a tracker asks for
  typedef enum logic [1:0] {
    RK_COMP        = 2'd0,
    RK_WRITE_GRANT = 2'd1,
    RK_COMP_DATA   = 2'd2
  } hn_rsp_kind_e;

  // Response request of a tracker to its requester's port
  typedef struct packed {
    hn_rsp_kind_e        kind;
    logic [HT_IDX_W-1:0] htid;
    logic [TXN_ID_W-1:0] txn_id;
    req_class_e          cls;
    cache_state_e        state;
    logic                err;
  } hn_rsp_req_t;

  // Error kinds of the error record
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_MEM_WRITE   = 4'd1,
    ERR_BAD_OP      = 4'd2,
    ERR_BAD_ID      = 4'd3,
    ERR_NO_WAITER   = 4'd4,
    ERR_DATA_BEYOND = 4'd5,
    ERR_NO_CREDIT   = 4'd6
  } hn_err_kind_e;

  // Channels named in the error record
  typedef enum logic [2:0] {
    CH_TXREQ = 3'd0,
    CH_TXDAT = 3'd1,
    CH_TXRSP = 3'd2,
    CH_MEM_B = 3'd3
  } hn_chan_e;

  // One error event; kind ERR_NONE is no event
  typedef struct packed {
    hn_err_kind_e           kind;
    hn_port_t               port;
    hn_chan_e               chan;
    logic [TXN_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
  } hn_err_t;

  // Beats of one line on a DATA_W link
  function automatic int beats_per_line(input int data_w);
    return LINE_W / data_w;
  endfunction

  // Port indices are small constants, so the upper bits of the argument are never set
  /* verilator lint_off UNUSEDSIGNAL */

  // Cache port number
  function automatic hn_port_t cpu_port(input int idx);
    hn_port_t port;
    port.cpu = 1'b1;
    port.idx = PORT_IDX_W'(idx);
    return port;
  endfunction

  // I/O port number
  function automatic hn_port_t io_port(input int idx);
    hn_port_t port;
    port.cpu = 1'b0;
    port.idx = PORT_IDX_W'(idx);
    return port;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic hop_is_write(input hn_op_e op);
    return (op == HOP_WRITE_UNIQUE_FULL) || (op == HOP_WRITE_UNIQUE_PTL) ||
           (op == HOP_WRITE_NO_SNOOP) || (op == HOP_WRITE_BACK);
  endfunction

  function automatic logic hop_skips_lookup(input hn_op_e op);
    return (op == HOP_READ_NO_SNOOP) || (op == HOP_WRITE_NO_SNOOP);
  endfunction

  // Pipeline to trackers

  localparam int MAX_WAY_W = $clog2(MAX_WAYS);

  // Memory read of a plan
  typedef enum logic [1:0] {
    MRD_NONE          = 2'd0,
    MRD_NOW           = 2'd1,
    MRD_NO_SNOOP_DATA = 2'd2
  } hn_mrd_plan_e;

  // Memory write of a plan: the requester's data unless cancelled, or a snooped dirty line
  typedef enum logic [1:0] {
    MWR_NONE  = 2'd0,
    MWR_DATA  = 2'd1,
    MWR_DIRTY = 2'd2
  } hn_mwr_plan_e;

  // Completion of a plan
  typedef enum logic [1:0] {
    PRSP_NONE      = 2'd0,
    PRSP_COMP      = 2'd1,
    PRSP_COMP_DATA = 2'd2
  } hn_rsp_plan_e;

  // What a transaction does once it is the head of its line
  typedef struct packed {
    snp_op_e            snp_op;
    logic [MAX_CPU-1:0] snp_targets;
    logic               grant;
    hn_mrd_plan_e       mrd;
    hn_mwr_plan_e       mwr;
    hn_rsp_plan_e       rsp;
    cache_state_e       state;
    logic               dirty_unique;
    logic               ack;
  } hn_plan_t;

  // Chain link to a tracker of the same line
  typedef struct packed {
    logic                valid;
    logic [HT_IDX_W-1:0] htid;
  } hn_link_t;

  // Tracker allocation from the decision stage; rec marks a tracker that keeps its way
  typedef struct packed {
    hn_req_t              req;
    logic [HT_IDX_W-1:0]  htid;
    hn_plan_t             plan;
    hn_link_t             pred;
    logic                 rec;
    logic [MAX_WAY_W-1:0] way;
  } hn_trk_alloc_t;

endpackage
