// Coherent link flits

package clb_link_pkg;

  import clb_pkg::*;

  // Transaction ID is the tracker index below a write bit
  localparam int TXN_ID_W = 8;
  localparam int TXN_IDX_W = TXN_ID_W - 1;
  localparam int DBID_W = 8;
  localparam int BEAT_NUM_W = 2;

  // RXRSP carries two flits a cycle
  localparam int RSP_LANES = 2;

  // Link credits
  localparam int LCRD_MAX = 15;
  localparam int LCRD_W = 4;
  localparam int RXRSP_CREDITS = 4;
  localparam int RXDAT_CREDITS = 8;

  typedef enum logic [2:0] {
    OP_NONE              = 3'd0,
    OP_READ_ONCE         = 3'd1,
    OP_READ_NO_SNOOP     = 3'd2,
    OP_WRITE_UNIQUE_FULL = 3'd3,
    OP_WRITE_UNIQUE_PTL  = 3'd4,
    OP_WRITE_NO_SNOOP    = 3'd5
  } req_op_e;

  typedef enum logic [1:0] {
    RSP_RETRY        = 2'd0,
    RSP_CREDIT_GRANT = 2'd1,
    RSP_WRITE_GRANT  = 2'd2,
    RSP_COMP         = 2'd3
  } rsp_kind_e;

  typedef enum logic {
    CLASS_READ  = 1'b0,
    CLASS_WRITE = 1'b1
  } req_class_e;

  // TXREQ
  typedef struct packed {
    req_op_e                op;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
    logic                   allow_retry;
  } txreq_t;

  // TXDAT header; data and byte enables travel beside it
  typedef struct packed {
    logic [DBID_W-1:0]     dbid;
    logic [BEAT_NUM_W-1:0] beat;
    logic                  last;
  } txdat_t;

  // TXRSP carries CompAck only
  typedef struct packed {logic [DBID_W-1:0] dbid;} txrsp_t;

  // RXRSP, one lane
  typedef struct packed {
    rsp_kind_e           kind;
    req_class_e          cls;
    logic [TXN_ID_W-1:0] txn_id;
    logic [DBID_W-1:0]   dbid;
    logic                err;
  } rxrsp_t;

  // RXDAT header; data travels beside it
  typedef struct packed {
    logic [TXN_ID_W-1:0]   txn_id;
    logic [BEAT_NUM_W-1:0] beat;
    logic                  err;
    logic                  last;
  } rxdat_t;

  function automatic logic op_is_write(input req_op_e op);
    return (op == OP_WRITE_UNIQUE_FULL) || (op == OP_WRITE_UNIQUE_PTL) || (op == OP_WRITE_NO_SNOOP);
  endfunction

endpackage
